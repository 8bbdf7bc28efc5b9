// =============================================================================
// dgv_regs.sv  Register block, job queue and completion records
// =============================================================================

module dgv_regs
  import dgv_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           dgv_axil_if.slave axil,
           dgv_job_if.regs   job,
    output logic             irq
);

  localparam int DescWords = 56;
  localparam int DescIndexWidth = 6;
  localparam int DescSlots = 1 << DescIndexWidth;
  localparam int WordIndexWidth = AxilAddrWidth - 2;
  localparam int QueuePtrWidth = $clog2(QueueDepth);
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int CompCountWidth = $clog2(CompDepth + 1);
  localparam int LutBits = SpatialEntries * LutWidth + RangeEntries * LutWidth;
  localparam int ParamBits = $bits(job_desc_t) - LutBits;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Word index of a descriptor register, counted from JOB_ID
  function automatic int desc_index(logic [AxilAddrWidth-1:0] offset);
    return (int'(offset) - int'(RegJobId)) >> 2;
  endfunction

  // Bits that software can write in each descriptor word (0 for a gap). The
  // functions run at elaboration only, so they are left out of coverage.
  // verilator coverage_off
  function automatic logic [AxilDataWidth-1:0] writable_mask(int index);
    logic [AxilAddrWidth-1:0] offset;
    offset = RegJobId + AxilAddrWidth'(index * 4);
    unique case (offset)
      RegJobId: return 32'h0000_FFFF;
      RegFrame: return 32'h07FF_0FFF;
      RegAlgo: return 32'h0000_3373;
      RegDisp: return 32'h0000_3FFF;
      RegCost: return 32'h0000_FFFF;
      RegSmooth: return 32'h7FFF_00FF;
      RegOuter: return 32'h000F_FFFF;
      RegTile01: return 32'h0FFF_0FFF;
      RegTile23: return 32'h0FFF_0FFF;
      RegTile4: return 32'h001F_0FFF;
      RegPost: return 32'h0000_FFFF;
      RegLeftBaseHi: return 32'h0000_00FF;
      RegRightBaseHi: return 32'h0000_00FF;
      RegDispBaseHi: return 32'h0000_00FF;
      RegConfBaseHi: return 32'h0000_00FF;
      RegScratchHi: return 32'h0000_00FF;
      RegLeftBaseLo, RegRightBaseLo, RegImgStride, RegDispBaseLo, RegDispStride,
      RegConfBaseLo, RegConfStride, RegScratchLo, RegScratchSize:
      return 32'hFFFF_FFFF;
      default: begin
        if ((offset >= RegSpatialLut) && (offset < RegSpatialLut + AxilAddrWidth'(SpatialEntries))) begin
          return 32'hFFFF_FFFF;
        end
        if ((offset >= RegRangeLut) && (offset < RegRangeLut + AxilAddrWidth'(RangeEntries))) begin
          return 32'hFFFF_FFFF;
        end
        return 32'h0000_0000;
      end
    endcase
  endfunction

  // One entry for every word of the 0x100 to 0x1FF window
  typedef logic [AxilDataWidth-1:0] mask_table_t[DescSlots];

  function automatic mask_table_t mask_table();
    mask_table_t table_out;
    for (int index = 0; index < DescSlots; index++) begin
      table_out[index] = (index < DescWords) ? writable_mask(index) : '0;
    end
    return table_out;
  endfunction
  // verilator coverage_on

  localparam mask_table_t WritableMask = mask_table();

  // ---------------------------------------------------------------------------
  // Write address and data capture
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WriteCollect,
    WriteCheck,
    WriteResponse
  } write_state_e;

  write_state_e                       write_state;
  logic                               aw_held;
  logic                               w_held;
  logic         [ WordIndexWidth-1:0] aw_word;
  logic         [  AxilDataWidth-1:0] w_data;
  logic         [AxilDataWidth/8-1:0] w_strb;
  logic         [  AxilDataWidth-1:0] w_byte_mask;
  logic                               write_go;
  logic         [                1:0] write_resp;
  logic                               unused_inputs;

  assign axil.awready  = rst_n && !aw_held;
  assign axil.wready   = rst_n && !w_held;
  assign axil.bvalid   = rst_n && (write_state == WriteResponse);
  assign axil.bresp    = write_resp;

  assign write_go      = (write_state == WriteCollect) && aw_held && w_held;

  // Protection and byte offset bits are not decoded
  assign unused_inputs = ^{axil.awprot, axil.arprot, axil.awaddr[1:0], axil.araddr[1:0]};

  for (genvar byte_index = 0; byte_index < AxilDataWidth / 8; byte_index++) begin : g_strobe
    assign w_byte_mask[byte_index*8+:8] = {8{w_strb[byte_index]}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) begin
        aw_held <= 1'b1;
      end else if (axil.bvalid && axil.bready) begin
        aw_held <= 1'b0;
      end
      if (axil.wvalid && axil.wready) begin
        w_held <= 1'b1;
      end else if (axil.bvalid && axil.bready) begin
        w_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.awvalid && axil.awready) begin
      aw_word <= axil.awaddr[AxilAddrWidth-1:2];
    end
    if (axil.wvalid && axil.wready) begin
      w_data <= axil.wdata;
      w_strb <= axil.wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic [WordIndexWidth-1:0] write_word;
  logic [ AxilAddrWidth-1:0] write_offset;
  logic [DescIndexWidth-1:0] write_index;
  logic                      write_desc_area;
  logic                      write_mapped;
  logic                      write_low_byte;
  logic                      submit_request;
  logic                      abort_request;
  logic                      int_clear_write;
  logic                      int_enable_write;
  logic                      comp_pop_write;

  assign write_word = aw_word;
  assign write_offset = {write_word, 2'b00};
  assign write_desc_area = (write_offset[AxilAddrWidth-1:8] == RegJobId[AxilAddrWidth-1:8]);
  assign write_index = write_offset[DescIndexWidth+1:2];
  assign write_low_byte = w_strb[0];

  always_comb begin
    unique case (write_offset)
      RegId, RegCtrl, RegStatus, RegIntStatus, RegIntEnable, RegRejectCode, RegCompId,
      RegCompCycles, RegCompUpdates, RegCompPop:
      write_mapped = 1'b1;
      default: write_mapped = write_desc_area && (WritableMask[write_index] != '0);
    endcase
  end

  assign submit_request   = write_go && (write_word == RegCtrl[AxilAddrWidth-1:2])
      && write_low_byte && w_data[CtrlSubmitBit];
  assign abort_request    = write_go && (write_word == RegCtrl[AxilAddrWidth-1:2])
      && write_low_byte && w_data[CtrlAbortBit];
  assign int_clear_write  = write_go && (write_word == RegIntStatus[AxilAddrWidth-1:2])
      && write_low_byte;
  assign int_enable_write = write_go && (write_word == RegIntEnable[AxilAddrWidth-1:2])
      && write_low_byte;
  assign comp_pop_write = write_go && (write_word == RegCompPop[AxilAddrWidth-1:2]);

  // ---------------------------------------------------------------------------
  // Descriptor registers
  // ---------------------------------------------------------------------------
  logic      [AxilDataWidth-1:0] desc_word[DescWords];
  job_desc_t                     staged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < DescWords; index++) begin
        desc_word[index] <= '0;
      end
    end else if (write_go && write_desc_area) begin
      for (int index = 0; index < DescWords; index++) begin
        if (write_index == DescIndexWidth'(index)) begin
          desc_word[index] <= ((desc_word[index] & ~w_byte_mask) | (w_data & w_byte_mask))
              & WritableMask[index];
        end
      end
    end
  end

  // Field decode of the descriptor words
  always_comb begin
    staged            = '0;
    staged.job_id     = desc_word[desc_index(RegJobId)][15:0];
    staged.width      = desc_word[desc_index(RegFrame)][11:0];
    staged.height     = desc_word[desc_index(RegFrame)][26:16];
    staged.algorithm  = algo_e'(desc_word[desc_index(RegAlgo)][1:0]);
    staged.levels     = desc_word[desc_index(RegAlgo)][6:4];
    staged.half_res   = desc_word[desc_index(RegAlgo)][8];
    staged.median_en  = desc_word[desc_index(RegAlgo)][9];
    staged.census     = census_e'(desc_word[desc_index(RegAlgo)][13:12]);
    staged.disp_range = desc_word[desc_index(RegDisp)][7:0];
    staged.iterations = desc_word[desc_index(RegDisp)][13:8];
    staged.w_census   = desc_word[desc_index(RegCost)][3:0];
    staged.w_ad       = desc_word[desc_index(RegCost)][7:4];
    staged.ad_thresh  = desc_word[desc_index(RegCost)][15:8];
    staged.slope      = desc_word[desc_index(RegSmooth)][7:0];
    staged.trunc      = desc_word[desc_index(RegSmooth)][30:16];
    for (int level = 0; level < NumLevels; level++) begin
      staged.outer[level] = desc_word[desc_index(RegOuter)][level*4+:OuterWidth];
    end
    staged.tile_width[0] = desc_word[desc_index(RegTile01)][11:0];
    staged.tile_width[1] = desc_word[desc_index(RegTile01)][27:16];
    staged.tile_width[2] = desc_word[desc_index(RegTile23)][11:0];
    staged.tile_width[3] = desc_word[desc_index(RegTile23)][27:16];
    staged.tile_width[4] = desc_word[desc_index(RegTile4)][11:0];
    staged.overlap = desc_word[desc_index(RegTile4)][20:16];
    staged.uniq_thresh = desc_word[desc_index(RegPost)][7:0];
    staged.conf_scale = desc_word[desc_index(RegPost)][15:8];
    staged.left_base = {
      desc_word[desc_index(RegLeftBaseHi)][7:0], desc_word[desc_index(RegLeftBaseLo)]
    };
    staged.right_base = {
      desc_word[desc_index(RegRightBaseHi)][7:0], desc_word[desc_index(RegRightBaseLo)]
    };
    staged.img_stride = desc_word[desc_index(RegImgStride)];
    staged.disp_base = {
      desc_word[desc_index(RegDispBaseHi)][7:0], desc_word[desc_index(RegDispBaseLo)]
    };
    staged.disp_stride = desc_word[desc_index(RegDispStride)];
    staged.conf_base = {
      desc_word[desc_index(RegConfBaseHi)][7:0], desc_word[desc_index(RegConfBaseLo)]
    };
    staged.conf_stride = desc_word[desc_index(RegConfStride)];
    staged.scratch_base = {
      desc_word[desc_index(RegScratchHi)][7:0], desc_word[desc_index(RegScratchLo)]
    };
    staged.scratch_size = desc_word[desc_index(RegScratchSize)];
    for (int entry = 0; entry < SpatialEntries; entry++) begin
      staged.spatial_lut[entry] = desc_word[desc_index(RegSpatialLut)+entry/4][(entry%4)*8+:8];
    end
    for (int entry = 0; entry < RangeEntries; entry++) begin
      staged.range_lut[entry] = desc_word[desc_index(RegRangeLut)+entry/4][(entry%4)*8+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Submit check
  // ---------------------------------------------------------------------------
  logic    check_done;
  reason_e check_reason;
  reason_e submit_reason;
  logic    submit_accept;
  logic    submit_reject;

  dgv_regs_check u_check (
      .clk   (clk),
      .rst_n (rst_n),
      .start (submit_request),
      .desc  (staged),
      .done  (check_done),
      .reason(check_reason)
  );

  logic                       queue_full;
  logic                       abort_active;
  logic                       submit_with_abort;
  logic [QueueCountWidth-1:0] queue_count;

  assign queue_full = (queue_count == QueueCountWidth'(QueueDepth));

  // A submit in the same write as an abort is rejected even when the abort
  // has already finished, because the abort is taken first
  always_comb begin
    if (queue_full) begin
      submit_reason = ReasonQueueFull;
    end else if (abort_active || submit_with_abort) begin
      submit_reason = ReasonAborting;
    end else begin
      submit_reason = check_reason;
    end
  end

  assign submit_accept = check_done && (submit_reason == ReasonNone);
  assign submit_reject = check_done && (submit_reason != ReasonNone);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state       <= WriteCollect;
      write_resp        <= RespOkay;
      submit_with_abort <= 1'b0;
    end else begin
      unique case (write_state)
        WriteCollect: begin
          if (write_go) begin
            write_resp        <= write_mapped ? RespOkay : RespSlverr;
            write_state       <= submit_request ? WriteCheck : WriteResponse;
            submit_with_abort <= abort_request;
          end
        end
        WriteCheck: begin
          if (check_done) begin
            write_state <= WriteResponse;
          end
        end
        WriteResponse: begin
          if (axil.bready) begin
            write_state <= WriteCollect;
          end
        end
        default: write_state <= WriteCollect;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ShadowEmpty,
    ShadowLoad,
    ShadowPending,
    ShadowRunning
  } shadow_state_e;

  shadow_state_e                      shadow_state;
  logic          [ QueuePtrWidth-1:0] queue_write_ptr;
  logic          [ QueuePtrWidth-1:0] queue_read_ptr;
  logic                               queue_pop;
  logic          [CompCountWidth-1:0] comp_count;
  logic                               comp_full;
  logic          [     ParamBits-1:0] head_params;
  logic          [       LutBits-1:0] head_luts;
  job_desc_t                          shadow;

  assign queue_pop = (shadow_state == ShadowEmpty) && (queue_count != '0)
      && !comp_full && !abort_active;

  // Parameters and LUTs in two arrays to keep each one in flops
  dgv_ram_1r1w #(
      .Width(ParamBits),
      .Depth(QueueDepth)
  ) u_queue_params (
      .clk       (clk),
      .write_en  (submit_accept),
      .write_addr(queue_write_ptr),
      .write_data(staged[$bits(job_desc_t)-1:LutBits]),
      .write_mask('1),
      .read_en   (queue_pop),
      .read_addr (queue_read_ptr),
      .read_data (head_params)
  );

  dgv_ram_1r1w #(
      .Width(LutBits),
      .Depth(QueueDepth)
  ) u_queue_luts (
      .clk       (clk),
      .write_en  (submit_accept),
      .write_addr(queue_write_ptr),
      .write_data(staged[LutBits-1:0]),
      .write_mask('1),
      .read_en   (queue_pop),
      .read_addr (queue_read_ptr),
      .read_data (head_luts)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write_ptr <= '0;
      queue_read_ptr  <= '0;
      queue_count     <= '0;
    end else if (abort_request) begin
      queue_read_ptr <= queue_write_ptr;
      queue_count    <= '0;
    end else begin
      if (submit_accept) begin
        queue_write_ptr <= queue_write_ptr + 1'b1;
      end
      if (queue_pop) begin
        queue_read_ptr <= queue_read_ptr + 1'b1;
      end
      if (submit_accept && !queue_pop) begin
        queue_count <= queue_count + 1'b1;
      end else if (queue_pop && !submit_accept) begin
        queue_count <= queue_count - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow set and job control
  // ---------------------------------------------------------------------------
  // A job leaves the queue when it is loaded into the shadow set. From then on
  // it counts as running, so an abort ends it with a record like a started job.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_state <= ShadowEmpty;
    end else begin
      unique case (shadow_state)
        ShadowEmpty: begin
          if (queue_pop) begin
            shadow_state <= ShadowLoad;
          end
        end
        ShadowLoad: shadow_state <= ShadowPending;
        ShadowPending: begin
          if (job.start_ready) begin
            shadow_state <= ShadowRunning;
          end
        end
        ShadowRunning: begin
          if (job.done_valid) begin
            shadow_state <= ShadowEmpty;
          end
        end
        default: shadow_state <= ShadowEmpty;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (shadow_state == ShadowLoad) begin
      shadow <= {head_params, head_luts};
    end
  end

  assign job.start_valid = (shadow_state == ShadowPending);
  assign job.desc        = shadow;
  assign job.abort       = abort_active && (shadow_state != ShadowEmpty);

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  logic abort_finish;

  assign abort_finish = abort_active && (shadow_state == ShadowEmpty);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_active <= 1'b0;
    end else if (abort_request) begin
      abort_active <= 1'b1;
    end else if (abort_finish) begin
      abort_active <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobIdWidth-1:0] job_id;
    status_e               status;
    logic [CountWidth-1:0] cycles;
    logic [CountWidth-1:0] updates;
  } record_t;

  logic    comp_push;
  logic    comp_pop;
  logic    comp_empty;
  record_t comp_record;
  record_t comp_head;

  assign comp_push = job.done_valid && (shadow_state == ShadowRunning);
  assign comp_pop = comp_pop_write && !comp_empty;
  assign comp_record = '{
          job_id: shadow.job_id,
          status: job.done_status,
          cycles: job.done_cycles,
          updates: job.done_updates
      };

  dgv_fifo #(
      .Width($bits(record_t)),
      .Depth(CompDepth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (comp_push),
      .push_data(comp_record),
      .pop      (comp_pop),
      .pop_data (comp_head),
      .empty    (comp_empty),
      .full     (comp_full)
  );

  // Record count for STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_count <= '0;
    end else if (comp_push && !comp_pop) begin
      comp_count <= comp_count + 1'b1;
    end else if (comp_pop && !comp_push) begin
      comp_count <= comp_count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Status, interrupt and reject code
  // ---------------------------------------------------------------------------
  logic    [IntBits-1:0] int_status;
  logic    [IntBits-1:0] int_enable;
  logic    [IntBits-1:0] int_set;
  logic    [IntBits-1:0] int_clear;
  reason_e               reject_code;

  always_comb begin
    int_set                  = '0;
    int_set[IntDoneBit]      = comp_push;
    int_set[IntErrorBit]     = comp_push && (job.done_status != StatusOk);
    int_set[IntRejectBit]    = submit_reject;
    int_set[IntAbortDoneBit] = abort_finish;
    int_clear                = int_clear_write ? w_data[IntBits-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status  <= '0;
      int_enable  <= '0;
      reject_code <= ReasonNone;
      irq         <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
      if (int_enable_write) begin
        int_enable <= w_data[IntBits-1:0];
      end
      if (check_done) begin
        reject_code <= submit_reason;
      end
      irq <= |(int_status & int_enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic                      ar_held;
  logic [WordIndexWidth-1:0] ar_word;
  logic                      read_valid;
  logic [ AxilDataWidth-1:0] read_data;
  logic [ AxilDataWidth-1:0] read_word;
  logic                      read_mapped;
  logic                      read_desc_area;
  logic [ AxilAddrWidth-1:0] read_offset;
  logic [DescIndexWidth-1:0] read_index;

  assign axil.arready = rst_n && !ar_held && !read_valid;
  assign axil.rvalid = rst_n && read_valid;
  assign axil.rdata = read_data;

  assign read_offset = {ar_word, 2'b00};
  assign read_desc_area = (read_offset[AxilAddrWidth-1:8] == RegJobId[AxilAddrWidth-1:8]);
  assign read_index = read_offset[DescIndexWidth+1:2];

  always_comb begin
    read_word   = '0;
    read_mapped = 1'b1;
    unique case (read_offset)
      RegId:         read_word = IdValue;
      RegCtrl:       read_word = '0;
      RegStatus: begin
        read_word[0]   = (shadow_state != ShadowEmpty);
        read_word[3:1] = 3'(queue_count);
        read_word[6:4] = 3'(comp_count);
        read_word[8]   = abort_active;
      end
      RegIntStatus:  read_word[IntBits-1:0] = int_status;
      RegIntEnable:  read_word[IntBits-1:0] = int_enable;
      RegRejectCode: read_word[ReasonWidth-1:0] = reject_code;
      RegCompId: begin
        if (!comp_empty) begin
          read_word[JobIdWidth-1:0] = comp_head.job_id;
          read_word[18:16]          = comp_head.status;
          read_word[31]             = 1'b1;
        end
      end
      RegCompCycles: begin
        if (!comp_empty) begin
          read_word = comp_head.cycles;
        end
      end
      RegCompUpdates: begin
        if (!comp_empty) begin
          read_word = comp_head.updates;
        end
      end
      RegCompPop:    read_word = '0;
      default: begin
        read_mapped = read_desc_area && (WritableMask[read_index] != '0);
        if (read_mapped) begin
          for (int index = 0; index < DescWords; index++) begin
            if (read_index == DescIndexWidth'(index)) begin
              read_word = desc_word[index];
            end
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held    <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      if (axil.arvalid && axil.arready) begin
        ar_held <= 1'b1;
      end else if (ar_held) begin
        ar_held    <= 1'b0;
        read_valid <= 1'b1;
      end else if (read_valid && axil.rready) begin
        read_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.arvalid && axil.arready) begin
      ar_word <= axil.araddr[AxilAddrWidth-1:2];
    end
    if (ar_held) begin
      read_data  <= read_word;
      axil.rresp <= read_mapped ? RespOkay : RespSlverr;
    end
  end

endmodule
