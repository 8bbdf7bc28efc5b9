// =============================================================================
// tb_regs.sv  Unit testbench of the register block
// =============================================================================

module tb_regs;
  import dgv_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int RegImageWords = 128;
  localparam int RegImageBase = 'h100;
  localparam int ResponseLimit = 1000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef int reg_image_t[RegImageWords];

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int dgv_dpi_check_desc(input int regs[128]);
  import "DPI-C" function int dgv_dpi_scratch_size(input int regs[128]);

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic irq;

  dgv_axil_if axil ();
  dgv_job_if job ();

  dgv_regs dut (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil),
      .job  (job),
      .irq  (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // ---------------------------------------------------------------------------
  // Register layout as software sees it
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] field_mask(input int offset);
    case (offset)
      'h100:                                                         return 32'h0000_FFFF;
      'h104:                                                         return 32'h07FF_0FFF;
      'h108:                                                         return 32'h0000_3373;
      'h10C:                                                         return 32'h0000_3FFF;
      'h110:                                                         return 32'h0000_FFFF;
      'h114:                                                         return 32'h7FFF_00FF;
      'h118:                                                         return 32'h000F_FFFF;
      'h11C, 'h120:                                                  return 32'h0FFF_0FFF;
      'h124:                                                         return 32'h001F_0FFF;
      'h128:                                                         return 32'h0000_FFFF;
      'h134, 'h13C, 'h14C, 'h15C, 'h16C:                             return 32'h0000_00FF;
      'h130, 'h138, 'h140, 'h148, 'h150, 'h158, 'h160, 'h168, 'h170: return 32'hFFFF_FFFF;
      default: begin
        if ((offset >= 'h180 && offset <= 'h1A0) || (offset >= 'h1C0 && offset <= 'h1DC)) begin
          return 32'hFFFF_FFFF;
        end
        return 32'h0;
      end
    endcase
  endfunction

  function automatic bit control_reg(input int offset);
    return offset inside {'h000, 'h008, 'h00C, 'h010, 'h014, 'h018, 'h020, 'h024, 'h028, 'h02C};
  endfunction

  function automatic bit mapped(input int offset);
    return control_reg(offset) || (field_mask(offset) != 0);
  endfunction

  // Descriptor the register block should hand over for a register image
  function automatic job_desc_t image_desc(input reg_image_t image);
    job_desc_t desc;
    desc            = '0;
    desc.job_id     = image[0][15:0];
    desc.width      = image[1][11:0];
    desc.height     = image[1][26:16];
    desc.algorithm  = algo_e'(image[2][1:0]);
    desc.levels     = image[2][6:4];
    desc.half_res   = image[2][8];
    desc.median_en  = image[2][9];
    desc.census     = census_e'(image[2][13:12]);
    desc.disp_range = image[3][7:0];
    desc.iterations = image[3][13:8];
    desc.w_census   = image[4][3:0];
    desc.w_ad       = image[4][7:4];
    desc.ad_thresh  = image[4][15:8];
    desc.slope      = image[5][7:0];
    desc.trunc      = image[5][30:16];
    for (int level = 0; level < NumLevels; level++) begin
      desc.outer[level] = OuterWidth'(image[6] >> (4 * level));
    end
    desc.tile_width[0] = XWidth'(image[7]);
    desc.tile_width[1] = XWidth'(image[7] >> 16);
    desc.tile_width[2] = XWidth'(image[8]);
    desc.tile_width[3] = XWidth'(image[8] >> 16);
    desc.tile_width[4] = XWidth'(image[9]);
    desc.overlap       = OverlapWidth'(image[9] >> 16);
    desc.uniq_thresh   = 8'(image[10]);
    desc.conf_scale    = 8'(image[10] >> 8);
    desc.left_base     = {8'(image[13]), 32'(image[12])};
    desc.right_base    = {8'(image[15]), 32'(image[14])};
    desc.img_stride    = image[16];
    desc.disp_base     = {8'(image[19]), 32'(image[18])};
    desc.disp_stride   = image[20];
    desc.conf_base     = {8'(image[23]), 32'(image[22])};
    desc.conf_stride   = image[24];
    desc.scratch_base  = {8'(image[27]), 32'(image[26])};
    desc.scratch_size  = image[28];
    for (int entry = 0; entry < SpatialEntries; entry++) begin
      desc.spatial_lut[entry] = 8'(image[32+entry/4] >> (8 * (entry % 4)));
    end
    for (int entry = 0; entry < RangeEntries; entry++) begin
      desc.range_lut[entry] = 8'(image[48+entry/4] >> (8 * (entry % 4)));
    end
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  // Signals change at the falling edge. A handshake is decided from the values
  // that settle before the rising edge that completes it.
  localparam time Settle = 100ps;

  reg_image_t image;

  initial begin
    axil.awaddr  = '0;
    axil.awprot  = '0;
    axil.awvalid = 1'b0;
    axil.wdata   = '0;
    axil.wstrb   = '0;
    axil.wvalid  = 1'b0;
    axil.bready  = 1'b0;
    axil.araddr  = '0;
    axil.arprot  = '0;
    axil.arvalid = 1'b0;
    axil.rready  = 1'b0;
    for (int index = 0; index < RegImageWords; index++) begin
      image[index] = 0;
    end
  end

  // Every access runs in one bus process, so the handshake code exists once
  typedef struct {
    bit          write;
    int          offset;
    logic [31:0] data;
    logic [3:0]  strobe;
    bit          check;
  } bus_request_t;

  bus_request_t        bus_requests   [$];
  int                  bus_issued = 0;
  int                  bus_done = 0;
  logic         [31:0] bus_data;
  logic         [ 1:0] bus_resp;

  initial begin
    forever begin
      bus_request_t request;
      int           cycle;
      int           delay;
      bit           aw_done;
      bit           w_done;
      bit           aw_fire;
      bit           w_fire;

      wait (bus_requests.size() != 0);
      request = bus_requests.pop_front();
      @(negedge clk);

      // Address and data, in either order or together
      cycle   = 0;
      aw_done = !request.write;
      w_done  = !request.write;
      delay   = $urandom_range(0, 2);
      while (!(aw_done && w_done)) begin
        axil.awvalid = !aw_done && (cycle >= delay);
        axil.awaddr  = AxilAddrWidth'(request.offset);
        axil.awprot  = 3'($urandom);
        axil.wvalid  = !w_done && (cycle >= 2 - delay);
        axil.wdata   = request.data;
        axil.wstrb   = request.strobe;
        #Settle;
        aw_fire = axil.awvalid && axil.awready;
        w_fire  = axil.wvalid && axil.wready;
        @(negedge clk);
        aw_done |= aw_fire;
        w_done |= w_fire;
        if (++cycle > ResponseLimit) $fatal(1, "write to 0x%03x not accepted", request.offset);
      end
      axil.awvalid = 1'b0;
      axil.wvalid = 1'b0;

      cycle = 0;
      while (!request.write) begin
        axil.arvalid = (cycle >= delay);
        axil.araddr  = AxilAddrWidth'(request.offset);
        axil.arprot  = 3'($urandom);
        #Settle;
        aw_fire = axil.arvalid && axil.arready;
        @(negedge clk);
        if (aw_fire) break;
        if (++cycle > ResponseLimit) $fatal(1, "read of 0x%03x not accepted", request.offset);
      end
      axil.arvalid = 1'b0;

      // Response, with random back-pressure
      cycle = 0;
      delay = $urandom_range(0, 2);
      forever begin
        if (request.write) axil.bready = (cycle >= delay);
        else axil.rready = (cycle >= delay);
        #Settle;
        if (request.write && axil.bvalid && axil.bready) begin
          bus_data = '0;
          bus_resp = axil.bresp;
          break;
        end
        if (!request.write && axil.rvalid && axil.rready) begin
          bus_data = axil.rdata;
          bus_resp = axil.rresp;
          break;
        end
        @(negedge clk);
        if (++cycle > ResponseLimit) $fatal(1, "no response from 0x%03x", request.offset);
      end
      @(negedge clk);
      axil.bready = 1'b0;
      axil.rready = 1'b0;

      // Response against the map, and software's own copy of what it wrote
      if (request.check && bus_resp != (mapped(request.offset) ? RespOkay : RespSlverr)) begin
        fail($sformatf(
             "%s 0x%03x: response %0d", request.write ? "write" : "read", request.offset, bus_resp
             ));
      end
      if (request.write && request.offset >= RegImageBase
          && request.offset < RegImageBase + 4 * RegImageWords) begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (request.strobe[byte_index]) begin
            image[(request.offset-RegImageBase)/4][byte_index*8+:8] = request.data[byte_index*8+:8];
          end
        end
      end
      bus_done++;
    end
  end

  task automatic bus_access(input bit write, input int offset, input logic [31:0] data,
                            input logic [3:0] strobe, input bit check);
    int ticket;
    ticket = ++bus_issued;
    bus_requests.push_back('{write, offset, data, strobe, check});
    wait (bus_done == ticket);
  endtask

  task automatic axil_write(input int offset, input logic [31:0] data, input logic [3:0] strobe,
                            output logic [1:0] resp);
    bus_access(1, offset, data, strobe, 0);
    resp = bus_resp;
  endtask

  task automatic axil_read(input int offset, output logic [31:0] data, output logic [1:0] resp);
    bus_access(0, offset, '0, '0, 0);
    data = bus_data;
    resp = bus_resp;
  endtask

  task automatic write_reg(input int offset, input logic [31:0] data);
    bus_access(1, offset, data, 4'hF, 1);
  endtask

  task automatic read_reg(input int offset, output logic [31:0] data);
    bus_access(0, offset, '0, '0, 1);
    data = bus_data;
  endtask

  task automatic expect_reg(input int offset, input logic [31:0] expected, input string what);
    logic [31:0] data;
    read_reg(offset, data);
    if (data !== expected) begin
      fail($sformatf("%s: 0x%03x reads 0x%08x, expected 0x%08x", what, offset, data, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler stand-in
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdWidth-1:0] job_id;
    status_e               status;
    logic [CountWidth-1:0] cycles;
    logic [CountWidth-1:0] updates;
  } record_t;

  typedef enum int {
    StandInIdle,
    StandInRun,
    StandInAbort,
    StandInDone
  } stand_in_e;

  stand_in_e stand_in;
  bit        hold_start = 0;
  int        job_cycles = 20;
  int        abort_cycles = 30;
  status_e   end_status = StatusOk;
  int        cycles_left;
  job_desc_t running_desc;
  record_t   finished;
  job_desc_t started               [$];
  record_t   expected_records      [$];

  assign job.start_ready  = rst_n && (stand_in == StandInIdle) && !hold_start;
  assign job.done_valid   = (stand_in == StandInDone);
  assign job.done_status  = finished.status;
  assign job.done_cycles  = finished.cycles;
  assign job.done_updates = finished.updates;

  always @(posedge clk) begin
    if (!rst_n) begin
      stand_in <= StandInIdle;
    end else begin
      unique case (stand_in)
        StandInIdle: begin
          if (job.start_valid && job.start_ready) begin
            running_desc <= job.desc;
            started.push_back(job.desc);
            cycles_left <= job_cycles;
            stand_in    <= StandInRun;
          end
        end
        StandInRun: begin
          if (job.abort) begin
            cycles_left <= $urandom_range(abort_cycles / 2, abort_cycles);
            stand_in    <= StandInAbort;
          end else if (cycles_left == 0) begin
            finished.job_id  <= running_desc.job_id;
            finished.status  <= end_status;
            finished.cycles  <= $urandom;
            finished.updates <= $urandom;
            stand_in         <= StandInDone;
          end else begin
            cycles_left <= cycles_left - 1;
          end
        end
        StandInAbort: begin
          if (cycles_left == 0) begin
            finished.job_id  <= running_desc.job_id;
            finished.status  <= StatusAborted;
            finished.cycles  <= $urandom;
            finished.updates <= $urandom;
            stand_in         <= StandInDone;
          end else begin
            cycles_left <= cycles_left - 1;
          end
        end
        StandInDone: begin
          expected_records.push_back(finished);
          if (job.desc !== running_desc) begin
            fail("shadow set changed while the job ran");
          end
          stand_in <= StandInIdle;
        end
        default: stand_in <= StandInIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  // Accepted jobs in submit order, for the descriptor handed to the scheduler
  job_desc_t accepted[$];

  // Writes a valid block-based job, with random LUTs, through the register port
  task automatic write_base_job(input int job_id);
    int base_values[29] = '{
        0,
        256 | (128 << 16),
        0,
        64 | (8 << 8),
        32'h0000_2F42,
        32'h0040_0010,
        32'h0001_1111,
        64 | (64 << 16),
        64 | (64 << 16),
        64,
        0,
        0,
        32'h1000_0000,
        0,
        32'h1010_0000,
        0,
        256,
        0,
        32'h2000_0000,
        0,
        512,
        0,
        32'h2100_0000,
        0,
        256,
        0,
        32'h3000_0000,
        0,
        32'h0100_0000
    };
    base_values[0] = job_id;
    for (int index = 0; index < 29; index++) begin
      if (field_mask('h100 + 4 * index) != 0) write_reg('h100 + 4 * index, base_values[index]);
    end
    for (int offset = 'h180; offset < 'h1E0; offset += 4) begin
      if (field_mask(offset) != 0) write_reg(offset, $urandom);
    end
  endtask

  // Submits the staged descriptor and checks the reason against the model;
  // queue_full and aborting give the queue state that software expects
  int reason_seen[ReasonScratch+1];

  task automatic submit_body(input bit queue_full, input bit aborting);
    logic [31:0] data;
    int model;
    int expected;
    model = dgv_dpi_check_desc(image);
    expected = queue_full ? int'(ReasonQueueFull) : aborting ? int'(ReasonAborting) : model;
    if (expected == 0) begin
      accepted.push_back(image_desc(image));
    end
    write_reg('h008, 32'h1);
    read_reg('h018, data);
    if (data <= 32'(ReasonScratch)) reason_seen[data]++;
    if (data !== 32'(expected)) begin
      fail($sformatf("submit: reason %0d, expected %0d (model %0d)", data, expected, model));
    end
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Waits until the block is idle with an empty queue, popping every record
  task automatic drain_jobs();
    logic [31:0] status;
    int guard = 0;
    forever begin
      read_reg('h00C, status);
      if (status[31:9] != 0 || status[7]) fail($sformatf("STATUS 0x%08x", status));
      if (status[6:4] != 0) begin
        check_record();
      end else if (status[0] == 0 && status[3:1] == 0 && status[8] == 0) begin
        break;
      end
      if (++guard > 10000) $fatal(1, "jobs did not drain");
    end
  endtask

  // Reads the head completion record, compares it and pops it
  task automatic check_record_body();
    logic [31:0] id;
    logic [31:0] cycles;
    logic [31:0] updates;
    record_t expected;
    read_reg('h020, id);
    read_reg('h024, cycles);
    read_reg('h028, updates);
    if (expected_records.size() == 0) begin
      fail("completion record without a finished job");
      return;
    end
    expected = expected_records.pop_front();
    if (id !== {1'b1, 12'h0, 3'(expected.status), expected.job_id}
        || cycles !== expected.cycles || updates !== expected.updates) begin
      fail($sformatf(
           "record 0x%08x %0d %0d, expected job %0d status %0d %0d %0d",
           id,
           cycles,
           updates,
           expected.job_id,
           expected.status,
           expected.cycles,
           expected.updates
           ));
    end
    write_reg('h02C, $urandom);
  endtask

  // Submits and record checks run in one process, so their code exists once
  typedef enum int {
    ServiceSubmit,
    ServiceRecord
  } service_e;

  typedef struct {
    service_e kind;
    bit       queue_full;
    bit       aborting;
  } service_request_t;

  service_request_t service_requests   [$];
  int               service_issued = 0;
  int               service_done = 0;

  initial begin
    forever begin
      service_request_t request;
      wait (service_requests.size() != 0);
      request = service_requests.pop_front();
      if (request.kind == ServiceSubmit) submit_body(request.queue_full, request.aborting);
      else check_record_body();
      service_done++;
    end
  end

  task automatic call_service(input service_e kind, input bit queue_full, input bit aborting);
    int ticket;
    ticket = ++service_issued;
    service_requests.push_back('{kind, queue_full, aborting});
    wait (service_done == ticket);
  endtask

  task automatic submit(input bit queue_full, input bit aborting);
    call_service(ServiceSubmit, queue_full, aborting);
  endtask

  task automatic check_record();
    call_service(ServiceRecord, 0, 0);
  endtask

  // Every started job must be the next accepted one, LUTs included
  always @(negedge clk) begin
    while (started.size() != 0) begin
      job_desc_t got;
      job_desc_t want;
      got = started.pop_front();
      if (accepted.size() == 0) begin
        fail($sformatf("job %0d started without an accepted submit", got.job_id));
      end else begin
        want = accepted.pop_front();
        if (got !== want)
          fail($sformatf("job %0d started with a different descriptor", got.job_id));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic reset_block(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      #Settle;
      if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid) begin
        fail("register port ready or valid during reset");
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    started.delete();
    accepted.delete();
    expected_records.delete();
    for (int index = 0; index < RegImageWords; index++) image[index] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Reset values, register map, strobes and responses
  task automatic test_map();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] expected[int];
    int          unmapped[$];

    expect_reg('h000, 32'h4447_5631, "ID");
    for (int offset = 'h004; offset <= 'h02C; offset += 4) begin
      if (offset != 'h000) expect_reg(offset, 32'h0, "reset value");
    end
    for (int offset = 'h100; offset < 'h1E0; offset += 4) begin
      if (field_mask(offset) != 0) begin
        expect_reg(offset, 32'h0, "descriptor reset value");
        expected[offset] = 0;
      end
    end

    // Unmapped offsets
    unmapped = '{
        'h004,
        'h01C,
        'h030,
        'h0FC,
        'h12C,
        'h144,
        'h154,
        'h164,
        'h174,
        'h17C,
        'h1A4,
        'h1BC,
        'h1E0,
        'h200,
        'h7F0,
        'hFFC
    };
    repeat (16) unmapped.push_back(4 * $urandom_range('h078, 'h3FF));
    foreach (unmapped[index]) begin
      axil_read(unmapped[index], data, resp);
      if (data !== 0 || resp !== RespSlverr) begin
        fail($sformatf("unmapped read 0x%03x: 0x%08x response %0d", unmapped[index], data, resp));
      end
      axil_write(unmapped[index], $urandom, 4'($urandom), resp);
      if (resp !== RespSlverr) begin
        fail($sformatf("unmapped write 0x%03x: response %0d", unmapped[index], resp));
      end
    end

    // Full words, then random strobes
    for (int pass = 0; pass < 6; pass++) begin
      foreach (expected[offset]) begin
        logic [31:0] value = $urandom;
        logic [ 3:0] strobe = (pass < 2) ? 4'hF : 4'($urandom);
        logic [31:0] byte_mask;
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          byte_mask[byte_index*8+:8] = {8{strobe[byte_index]}};
        end
        axil_write(offset, value, strobe, resp);
        if (resp !== RespOkay) fail($sformatf("write 0x%03x: response %0d", offset, resp));
        expected[offset] = ((expected[offset] & ~byte_mask) | (value & byte_mask)) &
            field_mask(offset);
      end
      foreach (expected[offset]) expect_reg(offset, expected[offset], "read back");
    end

    // Read-only and write-only registers
    foreach (unmapped[index]) begin
      axil_write(unmapped[index], 32'hFFFF_FFFF, 4'hF, resp);
    end
    write_reg('h000, 32'hFFFF_FFFF);
    write_reg('h00C, 32'hFFFF_FFFF);
    write_reg('h018, 32'hFFFF_FFFF);
    write_reg('h020, 32'hFFFF_FFFF);
    write_reg('h024, 32'hFFFF_FFFF);
    write_reg('h028, 32'hFFFF_FFFF);
    write_reg('h02C, 32'hFFFF_FFFF);
    write_reg('h008, 32'h0);
    expect_reg('h000, 32'h4447_5631, "ID after write");
    for (int offset = 'h004; offset <= 'h02C; offset += 4) begin
      if (offset != 'h000) expect_reg(offset, 32'h0, "read-only after write");
    end
    foreach (expected[offset]) expect_reg(offset, expected[offset], "after ignored writes");

    // Interrupt enable with its strobe
    write_reg('h014, 32'hFFFF_FFFF);
    expect_reg('h014, 32'hF, "INT_ENABLE");
    axil_write('h014, 32'h0, 4'hE, resp);
    expect_reg('h014, 32'hF, "INT_ENABLE without byte 0");
    axil_write('h014, 32'h5, 4'h1, resp);
    expect_reg('h014, 32'h5, "INT_ENABLE byte 0");
    if (irq !== 1'b0) fail("irq without a status bit");
  endtask

  // W1C status bits and the interrupt of each
  task automatic expect_irq(input logic [3:0] status, input logic [3:0] enable);
    wait_cycles(3);
    if (irq !== |(status & enable)) begin
      fail($sformatf("irq %0d with status 0x%x and enable 0x%x", irq, status, enable));
    end
  endtask

  task automatic test_irq();
    logic [1:0] resp;

    // Reject of an empty descriptor
    submit(0, 0);
    expect_reg('h010, 32'h4, "REJECT status");
    expect_irq(4'h4, 4'h0);
    write_reg('h014, 32'h4);
    expect_irq(4'h4, 4'h4);
    axil_write('h010, 32'hF, 4'h0, resp);
    if (resp !== RespOkay) fail("W1C without strobe: response");
    expect_reg('h010, 32'h4, "W1C without strobe");
    write_reg('h010, 32'hB);
    expect_reg('h010, 32'h4, "W1C of other bits");
    write_reg('h010, 32'h4);
    expect_reg('h010, 32'h0, "W1C");
    expect_irq(4'h0, 4'h4);

    // Done of a job
    write_reg('h014, 32'h0);
    write_base_job(1);
    submit(0, 0);
    wait_cycles(2 * job_cycles);
    expect_reg('h010, 32'h1, "DONE status");
    expect_irq(4'h1, 4'h0);
    write_reg('h014, 32'h1);
    expect_irq(4'h1, 4'h1);
    write_reg('h014, 32'hE);
    expect_irq(4'h1, 4'hE);
    check_record();
    write_reg('h010, 32'h1);

    // Error of a job
    end_status = StatusWriteError;
    write_reg('h100, 2);
    submit(0, 0);
    wait_cycles(2 * job_cycles);
    expect_reg('h010, 32'h3, "DONE and ERROR status");
    expect_irq(4'h3, 4'hE);
    write_reg('h014, 32'h0);
    expect_irq(4'h3, 4'h0);
    check_record();
    write_reg('h010, 32'h2);
    expect_reg('h010, 32'h1, "W1C of ERROR");
    write_reg('h010, 32'h1);
    end_status = StatusOk;

    // Abort while idle finishes at once
    write_reg('h014, 32'h8);
    write_reg('h008, 32'h2);
    expect_reg('h010, 32'h8, "ABORT_DONE status");
    expect_reg('h00C, 32'h0, "STATUS after an idle abort");
    expect_irq(4'h8, 4'h8);
    write_reg('h010, 32'h8);
    expect_irq(4'h0, 4'h8);
  endtask

  // Register writes that turn the base job into one aimed at a reason
  typedef struct {
    int offset;
    int value;
  } reg_write_t;

  task automatic apply(input reg_write_t writes[$]);
    foreach (writes[index]) write_reg(writes[index].offset, writes[index].value);
  endtask

  // Scratch size at the model's requirement and one byte below it
  task automatic submit_scratch_edges(input int job_id);
    int required;
    write_reg('h100, job_id);
    required = dgv_dpi_scratch_size(image);
    write_reg('h170, required);
    submit(0, 0);
    drain_jobs();
    if (required > 0) begin
      write_reg('h170, required - 1);
      submit(0, 0);
      drain_jobs();
    end
  endtask

  task automatic test_reject();
    reg_write_t cases[$][$];

    // One register set per case, each on top of the base job
    cases.push_back('{'{'h108, 3}});
    cases.push_back('{'{'h104, 63 | (128 << 16)}});
    cases.push_back('{'{'h104, 2049 | (128 << 16)}});
    cases.push_back('{'{'h104, 256 | (31 << 16)}});
    cases.push_back('{'{'h104, 256 | (1281 << 16)}});
    cases.push_back('{'{'h10C, 15 | (8 << 8)}});
    cases.push_back('{'{'h10C, 129 | (4 << 8)}});
    cases.push_back('{'{'h10C, 64 | (7 << 8)}});
    cases.push_back('{'{'h10C, 64 | (2 << 8)}});
    cases.push_back('{'{'h10C, 16 | (34 << 8)}});
    cases.push_back('{'{'h10C, 128 | (8 << 8)}});
    cases.push_back('{'{'h10C, 64 | (10 << 8)}});
    cases.push_back('{'{'h108, 3 << 12}});
    cases.push_back('{'{'h108, 2 | (0 << 4)}});
    cases.push_back('{'{'h108, 2 | (5 << 4)}});
    cases.push_back('{'{'h104, 64 | (32 << 16)}, '{'h108, 2 | (4 << 4) | (1 << 8)}, '{'h124, 16}});
    cases.push_back('{'{'h108, 1}, '{'h118, 32'h0001_1110}});
    cases.push_back('{'{'h108, 2 | (3 << 4)}, '{'h118, 32'h0001_1011}});
    cases.push_back('{'{'h11C, 63 | (64 << 16)}});
    cases.push_back('{'{'h11C, 14 | (64 << 16)}});
    cases.push_back('{'{'h11C, 2050 | (64 << 16)}});
    cases.push_back('{'{'h108, 2 | (2 << 4) | (1 << 8)}, '{'h11C, 64 | (13 << 16)}});
    cases.push_back('{'{'h124, 64 | (3 << 16)}});
    cases.push_back('{'{'h11C, 16 | (64 << 16)}, '{'h124, 64 | (8 << 16)}});
    cases.push_back('{'{'h124, 64 | (30 << 16)}, '{'h11C, 128 | (64 << 16)}});
    // Hierarchical, four levels at 1280x800 with OV = 16, whose level 3 tiles never advance
    cases.push_back('{'{'h104, 1280 | (800 << 16)}, '{'h108, 2 | (4 << 4)},
                    '{'h11C, 256 | (128 << 16)}, '{'h120, 64 | (64 << 16)},
                    '{'h124, 64 | (16 << 16)}, '{'h140, 1280}, '{'h150, 2560}, '{'h160, 1280}});
    cases.push_back('{'{'h130, 32'h1000_0008}});
    cases.push_back('{'{'h13C, 32'h0000_00FF}, '{'h138, 32'h0000_0004}});
    cases.push_back('{'{'h148, 32'h2000_0001}});
    cases.push_back('{'{'h158, 32'h2100_0002}});
    cases.push_back('{'{'h168, 32'h3000_0800}});
    cases.push_back('{'{'h140, 264}});
    cases.push_back('{'{'h140, 240}});
    cases.push_back('{'{'h150, 496}});
    cases.push_back('{'{'h160, 248}});
    cases.push_back('{'{'h108, 1}, '{'h170, 0}});
    cases.push_back('{'{'h108, 0 | (1 << 9)}, '{'h170, 0}});

    foreach (cases[index]) begin
      write_base_job(100 + index);
      apply(cases[index]);
      submit(0, 0);
      drain_jobs();
    end

    // Scratch requirement of each algorithm and post-pass
    write_base_job(200);
    apply('{'{'h104, 1000 | (116 << 16)}, '{'h108, 1}, '{'h11C, 64 | (64 << 16)},
          '{'h124, 64 | (8 << 16)}, '{'h140, 1008}, '{'h150, 2000}, '{'h160, 1008}});
    submit_scratch_edges(201);
    apply('{'{'h108, 1 | (1 << 9)}});
    submit_scratch_edges(202);
    apply('{'{'h108, 2 | (3 << 4) | (1 << 8)}, '{'h118, 32'h0002_3450}, '{'h11C, 64 | (32 << 16)},
          '{'h120, 16 | (16 << 16)}, '{'h124, 16 | (2 << 16)}});
    submit_scratch_edges(203);
    apply('{'{'h108, 2 | (4 << 4)}, '{'h124, 16 | (2 << 16)}, '{'h128, 8}});
    submit_scratch_edges(204);
    apply('{'{'h108, 0}, '{'h128, 0}});
    submit_scratch_edges(205);

    // Hierarchical at half resolution, whose coarsest level 4 is one tile wide
    apply('{'{'h108, 2 | (4 << 4) | (1 << 8)}, '{'h124, 64 | (2 << 16)}});
    submit_scratch_edges(206);

    for (int code = 0; code <= int'(ReasonScratch); code++) begin
      if (code != int'(ReasonQueueFull) && code != int'(ReasonAborting) && reason_seen[code] == 0) begin
        fail($sformatf("reason %0d never seen", code));
      end
    end
  endtask

  // Random descriptors near every limit, checked against the model
  function automatic int pick(input int values[$]);
    return values[$urandom_range(0, values.size()-1)];
  endfunction

  function automatic bit rare(input int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  task automatic write_random_job(input int job_id);
    int width;
    int height;
    int algorithm;
    int levels;
    int disp_range;
    int iterations;
    int overlap;
    int tile_width [NumLevels];
    int outer;
    int word;
    int row_bytes;

    width = rare(5) ? pick('{0, 63, 2049, 4095}) :
        pick('{64, 65, 100, 127, 256, 333, 640, 1000, 1023, 1280, 2048, $urandom_range(64, 2048)});
    height = rare(5) ? pick('{0, 31, 1281, 2047}) :
        pick('{32, 33, 64, 100, 116, 128, 480, 800, 1280, $urandom_range(32, 1280)});
    algorithm = rare(3) ? 3 : $urandom_range(0, 2);
    levels = rare(5) ? pick('{0, 5, 7}) : $urandom_range(1, 4);
    disp_range = rare(5) ? pick('{0, 15, 129, 255}) :
        pick('{16, 17, 63, 64, 100, 128, $urandom_range(16, 128)});
    iterations = 2 * $urandom_range(2, 16);
    if (!rare(15)) begin
      while (iterations * disp_range > 512 && iterations > 4) iterations -= 2;
    end
    if (rare(5)) iterations = pick('{0, 2, 3, 5, 33, 34, 63});
    for (int level = 0; level < NumLevels; level++) begin
      tile_width[level] = rare(4) ? pick('{0, 14, 15, 63, 2050, 4094}) :
          pick('{16, 32, 48, 64, 96, 128, 256, 1000, 2048, 2 * $urandom_range(8, 1024)});
    end
    overlap = rare(10) ? $urandom_range(0, 31) : 2 * $urandom_range(0, pick('{1, 3, 7, 15}));
    outer   = $urandom_range(0, 32'hFFFFF);
    if (!rare(10)) begin
      for (int level = 0; level < NumLevels; level++) begin
        if (outer[level*4+:4] == 0) outer[level*4+:4] = 1;
      end
    end

    write_reg('h100, job_id);
    write_reg('h104, width | (height << 16));
    write_reg('h108, algorithm | (levels << 4) | ($urandom_range(0, 1) << 8) | ($urandom_range(0, 1
              ) << 9) | ((rare(3) ? 3 : $urandom_range(0, 2)) << 12));
    write_reg('h10C, disp_range | (iterations << 8));
    write_reg('h110, $urandom);
    write_reg('h114, $urandom);
    write_reg('h118, outer);
    write_reg('h11C, tile_width[0] | (tile_width[1] << 16));
    write_reg('h120, tile_width[2] | (tile_width[3] << 16));
    write_reg('h124, tile_width[4] | (overlap << 16));
    write_reg('h128, rare(50) ? 0 : $urandom);
    for (int offset = 'h130; offset <= 'h168; offset += 8) begin
      if (offset == 'h140 || offset == 'h150 || offset == 'h160) begin
        row_bytes = (offset == 'h150) ? 2 * (width & 'hFFF) : (width & 'hFFF);
        word = ((row_bytes + 15) & ~15) + 16 * $urandom_range(0, 3);
        if (rare(4)) word = pick('{word - 16, word + 8, row_bytes - 1, 0});
        write_reg(offset, word);
      end else begin
        write_reg(offset, rare(3) ? $urandom : ($urandom & ~15));
        write_reg(offset + 4, $urandom);
      end
    end
    for (int offset = 'h180; offset <= 'h1A0; offset += 4) write_reg(offset, $urandom);
    for (int offset = 'h1C0; offset <= 'h1DC; offset += 4) write_reg(offset, $urandom);
  endtask

  task automatic test_random_check();
    int count;
    int code;
    int required;
    if (!$value$plusargs("jobs=%d", count)) count = 300;
    for (int index = 0; index < count; index++) begin
      write_random_job(index);

      // The model sizes scratch only for a descriptor that passes every earlier check
      code = dgv_dpi_check_desc(image);
      required = (code == 0 || code == int'(ReasonScratch)) ? dgv_dpi_scratch_size(image) :
          int'($urandom_range(0, 32'h00FF_FFFF));
      case ($urandom_range(
          0, 5
      ))
        0:       write_reg('h170, required);
        1:       write_reg('h170, required - 1);
        2:       write_reg('h170, required + $urandom_range(1, 4096));
        3:       write_reg('h170, $urandom);
        4:       write_reg('h170, 0);
        default: write_reg('h170, 32'hFFFF_FFFF);
      endcase
      submit(0, 0);
      drain_jobs();
    end
    $display("random descriptors: %0d accepted of %0d", reason_seen[0], count);
    foreach (reason_seen[reason]) $display("  reason %2d: %0d", reason, reason_seen[reason]);
  endtask

  // Full queue and descriptor copies
  task automatic test_queue();

    hold_start = 1;
    job_cycles = 50;
    for (int index = 0; index < 1 + QueueDepth; index++) begin
      write_base_job(10 + index);
      write_reg('h10C, 16 + index | (8 << 8));
      submit(0, 0);
    end
    expect_reg('h00C, 32'h1 | (QueueDepth << 1), "STATUS with a full queue");
    write_base_job(20);
    submit(1, 0);
    expect_reg('h00C, 32'h1 | (QueueDepth << 1), "STATUS after QUEUE_FULL");

    // Staging registers change while jobs wait and run
    hold_start = 0;
    for (int index = 0; index < 40; index++) begin
      write_reg('h180 + 4 * $urandom_range(0, 8), $urandom);
      write_reg('h100 + 4 * $urandom_range(0, 10), $urandom);
    end
    drain_jobs();
    if (expected_records.size() != 0) fail("records left after the queue drained");
  endtask

  // Five jobs without completion reads: the fifth waits for a free record
  task automatic test_five_jobs();
    job_cycles = 10;
    for (int index = 0; index < 5; index++) begin
      write_base_job(30 + index);
      submit(0, 0);
    end
    wait_cycles(500);
    expect_reg('h00C, (CompDepth << 4) | (1 << 1), "STATUS with every record full");
    if (expected_records.size() != CompDepth) fail("a fifth job ran with every record full");

    // Long jobs: one running and four queued, then all left to finish
    check_record();
    wait_cycles(100);
    while (expected_records.size() != 0) check_record();
    job_cycles = 300;
    hold_start = 1;
    for (int index = 0; index < 5; index++) begin
      write_base_job(40 + index);
      submit(0, 0);
    end
    hold_start = 0;
    wait_cycles(6 * 300);
    expect_reg('h00C, (CompDepth << 4) | (1 << 1), "STATUS after five long jobs");
    check_record();
    wait_cycles(400);
    expect_reg('h00C, CompDepth << 4, "STATUS after the fifth job");
    for (int index = 0; index < CompDepth; index++) check_record();
    expect_reg('h020, 32'h0, "COMP_ID with no record");
  endtask

  // Abort: running job, queued jobs, submit during the abort
  task automatic test_abort();
    logic [31:0] status;

    job_cycles = 100000;
    for (int index = 0; index < 4; index++) begin
      write_base_job(50 + index);
      submit(0, 0);
    end
    expect_reg('h00C, 32'h1 | (3 << 1), "STATUS before the abort");

    // The stand-in takes up to 500 cycles to end the aborted job, which
    // keeps the abort in progress over the next submit's check
    write_base_job(60);
    abort_cycles = 500;
    write_reg('h014, 32'hF);
    write_reg('h008, 32'h2);
    accepted.delete();
    read_reg('h00C, status);
    if (!status[8] || status[3:1] != 0 || !status[0]) begin
      fail($sformatf("STATUS 0x%08x during the abort", status));
    end
    if (!job.abort) fail("abort not passed to the scheduler");
    submit(0, 1);
    wait (stand_in == StandInDone);
    wait_cycles(100);
    expect_reg('h00C, 32'h1 << 4, "STATUS after the abort");
    expect_reg('h010, 32'hF, "INT_STATUS after the abort");
    expect_reg('h020, {1'b1, 12'h0, 3'(StatusAborted), 16'(50)}, "aborted record");
    check_record();
    if (expected_records.size() != 0) fail("records of discarded jobs");
    write_reg('h010, 32'hF);
    abort_cycles = 30;

    // The block runs jobs again
    job_cycles   = 20;
    write_base_job(70);
    submit(0, 0);
    drain_jobs();

    // Submit and abort in one write while idle: the abort is taken first
    write_base_job(71);
    write_reg('h008, 32'h3);
    expect_reg('h018, 32'(ReasonAborting), "submit with an idle abort");
    drain_jobs();
    expect_reg('h010, 32'hD, "INT_STATUS after submit with abort");
  endtask

  // Reset in the middle of accesses and jobs, then an access in the first cycle
  task automatic test_reset();

    // Write waiting for bready and a read waiting for rready
    write_reg('h014, 32'hF);
    @(negedge clk);
    axil.awvalid = 1'b1;
    axil.awaddr  = 'h100;
    axil.wvalid  = 1'b1;
    axil.wdata   = 32'h1234;
    axil.wstrb   = 4'hF;
    axil.arvalid = 1'b1;
    axil.araddr  = 'h000;
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.arvalid = 1'b0;
    wait_cycles(3);
    if (!axil.bvalid || !axil.rvalid) fail("responses not pending before the reset");
    reset_block(3);

    // Write and read presented in the first cycle after reset
    axil.awvalid = 1'b1;
    axil.awaddr  = 'h104;
    axil.wvalid  = 1'b1;
    axil.wdata   = 32'h0055_0077;
    axil.wstrb   = 4'hF;
    axil.arvalid = 1'b1;
    axil.araddr  = 'h000;
    #Settle;
    if (!axil.awready || !axil.wready || !axil.arready) fail("first cycle after reset not ready");
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.arvalid = 1'b0;
    axil.bready  = 1'b1;
    axil.rready  = 1'b1;
    wait_cycles(3);
    axil.bready = 1'b0;
    axil.rready = 1'b0;
    expect_reg('h104, 32'h0055_0077, "write in the first cycle after reset");
    expect_reg('h100, 32'h0, "write before reset");
    expect_reg('h014, 32'h0, "INT_ENABLE after reset");

    // Reset with a job running, jobs queued and a submit in its check
    job_cycles = 100000;
    for (int index = 0; index < 3; index++) begin
      write_base_job(80 + index);
      submit(0, 0);
    end
    write_base_job(90);
    @(negedge clk);
    axil.awvalid = 1'b1;
    axil.awaddr  = 'h008;
    axil.wvalid  = 1'b1;
    axil.wdata   = 32'h1;
    axil.wstrb   = 4'hF;
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    wait_cycles(20);
    reset_block(2);

    // Read in the first cycle after reset
    axil.arvalid = 1'b1;
    axil.araddr  = 'h00C;
    #Settle;
    if (!axil.arready) fail("read in the first cycle after reset not accepted");
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.rready  = 1'b1;
    #Settle;
    while (!axil.rvalid) begin
      @(negedge clk);
      #Settle;
    end
    if (axil.rdata !== 32'h0) fail($sformatf("STATUS 0x%08x after reset", axil.rdata));
    @(negedge clk);
    axil.rready = 1'b0;
    expect_reg('h020, 32'h0, "COMP_ID after reset");
    expect_reg('h010, 32'h0, "INT_STATUS after reset");

    // A job runs after the reset
    job_cycles = 20;
    write_base_job(91);
    submit(0, 0);
    drain_jobs();
  endtask

  initial begin
    string test;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "map";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "map":    test_map();
      "irq":    test_irq();
      "reject": test_reject();
      "random": test_random_check();
      "queue":  test_queue();
      "r10":    test_five_jobs();
      "abort":  test_abort();
      "reset":  test_reset();
      default:  $fatal(1, "unknown test %s", test);
    endcase

    wait_cycles(10);
    if (accepted.size() != 0) fail($sformatf("%0d accepted jobs never started", accepted.size()));
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
