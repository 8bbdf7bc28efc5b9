// =============================================================================
// tb_post.sv
// Unit testbench of the post-filter and upsampler
// =============================================================================

// The C model runs the whole job on a generated scene. Its raw maps of level f
// and the left image are loaded into the memory model, both units run the
// post-pass, and the final maps in memory must equal the model's bit for bit.
// Every pixel byte must be written exactly once and no other byte at all.
//
// Plusargs: +width +height +half +median +uniq +conf_scale +lut (0 or 1)
// +kind (scene) +range (L) +latency_min +latency_max +ready_percent
// +data_percent (memory handshakes) +flush_at (cycles into
// the first job, which is then flushed and run again) +second (a second job
// with half resolution toggled and the other LUT set).
module tb_post;
  import dgv_pkg::*;

  import "DPI-C" function void dgv_dpi_scene(
    input int seed,
    input int kind,
    input int width,
    input int height,
    input int max_disp
  );
  import "DPI-C" function int dgv_dpi_scene_pixel(
    input int image,
    input int x,
    input int y
  );
  import "DPI-C" function int dgv_dpi_check_desc(input int regs[128]);
  import "DPI-C" function int dgv_dpi_scratch_size(input int regs[128]);
  import "DPI-C" function void dgv_dpi_run(
    input int regs[128],
    input int double_mode
  );
  import "DPI-C" function int dgv_dpi_disp(
    input int x,
    input int y
  );
  import "DPI-C" function int dgv_dpi_conf(
    input int x,
    input int y
  );
  import "DPI-C" function int dgv_dpi_raw_disp(
    input int x,
    input int y
  );
  import "DPI-C" function int dgv_dpi_raw_conf(
    input int x,
    input int y
  );

  localparam int WatchdogCycles = 3_000_000;
  localparam int JobCycles = 1_500_000;
  localparam int TagWidth = 8;
  localparam int Regs = 128;
  localparam addr_t PageBytes = 4096;

  logic   clk;
  logic   rst_n;
  longint cycle;
  int     seed;
  int     failures;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Design and memory
  // ---------------------------------------------------------------------------
  dgv_post_if filter_ctrl ();
  dgv_post_if upsample_ctrl ();
  dgv_pixel_if #(.Lanes(4)) pixels ();
  dgv_rd_if #(.TagWidth(TagWidth)) read_port[2] ();
  dgv_wr_if #(.TagWidth(TagWidth)) write_port[2] ();

  dgv_postfilter u_postfilter (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (filter_ctrl),
      .rd    (read_port[0]),
      .wr    (write_port[0]),
      .pixels(pixels)
  );

  dgv_upsample u_upsample (
      .clk   (clk),
      .rst_n (rst_n),
      .ctrl  (upsample_ctrl),
      .pixels(pixels),
      .rd    (read_port[1]),
      .wr    (write_port[1])
  );

  tb_post_mem #(
      .NumRead (2),
      .NumWrite(2),
      .TagWidth(TagWidth)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .rd   (read_port),
      .wr   (write_port)
  );

  // ---------------------------------------------------------------------------
  // Job settings
  // ---------------------------------------------------------------------------
  typedef struct {
    int    width;
    int    height;
    int    half;
    int    median;
    int    uniq;
    int    conf_scale;
    int    lut;
    int    kind;
    int    disp_range;
    addr_t left_base;
    int    img_stride;
    addr_t disp_base;
    int    disp_stride;
    addr_t conf_base;
    int    conf_stride;
    addr_t scratch_base;
  } job_t;

  function automatic int plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) begin
      return value;
    end
    return fallback;
  endfunction

  function automatic int pad16(int bytes);
    return (bytes + 15) / 16 * 16;
  endfunction

  // Bases sit at random 16-byte offsets near 4 KB boundaries, and strides
  // carry random padding, so rows and bursts cross pages in many places.
  function automatic job_t make_job();
    job_t job;
    job.width        = plusarg("width", 64);
    job.height       = plusarg("height", 32);
    job.half         = plusarg("half", 0);
    job.median       = plusarg("median", 1);
    job.uniq         = plusarg("uniq", 0);
    job.conf_scale   = plusarg("conf_scale", 16);
    job.lut          = plusarg("lut", 0);
    job.kind         = plusarg("kind", 1);
    job.disp_range   = plusarg("range", 16);
    job.left_base    = 40'h81_2340_0000 + PageBytes - addr_t'(16 * $urandom_range(8));
    job.img_stride   = pad16(job.width) + 16 * int'($urandom_range(3));
    job.disp_base    = 40'h40_0001_0000 + PageBytes - addr_t'(16 * $urandom_range(40));
    job.disp_stride  = pad16(2 * job.width) + 16 * int'($urandom_range(3));
    job.conf_base    = 40'h50_0002_0000 + PageBytes - addr_t'(16 * $urandom_range(40));
    job.conf_stride  = pad16(job.width) + 16 * int'($urandom_range(3));
    job.scratch_base = 40'h20_0000_0000 + PageBytes * addr_t'($urandom_range(15));
    return job;
  endfunction

  // LUT set 0: spatial weights falling with distance, a range kernel that
  // reaches 0; set 1: values from the seed, with zeros and full-scale entries.
  function automatic logic [7:0] spatial_value(job_t job, int entry);
    int phase = entry / 9;
    int k = entry % 9;
    int dx = (k % 3) - 1;
    int dy = (k / 3) - 1;
    int fx = 2 * dx - (phase % 2) + 1;
    int fy = 2 * dy - (phase / 2) + 1;
    if (job.lut == 0) begin
      return 8'(255 >> ((fx * fx + fy * fy) / 3));
    end
    return 8'((entry * 97 + seed * 13) % 7 == 0 ? 0 : (entry * 59 + seed) % 256);
  endfunction

  function automatic logic [7:0] range_value(job_t job, int entry);
    if (job.lut == 0) begin
      return (entry < 12) ? 8'(255 - 21 * entry) : 8'd0;
    end
    return (entry % 5 == 3) ? 8'd255 : 8'((entry * 71 + seed * 7) % 256);
  endfunction

  // Register image as software writes it, and the same fields as a descriptor
  function automatic void make_regs(job_t job, output int regs[Regs]);
    foreach (regs[index]) begin
      regs[index] = 0;
    end
    regs['h00] = 32'h0000_1234;
    regs['h01] = job.width | (job.height << 16);
    regs['h02] = 0 | (1 << 4) | (job.half << 8) | (job.median << 9);
    regs['h03] = job.disp_range | (4 << 8);
    regs['h04] = 4 | (2 << 4) | (20 << 8);
    regs['h05] = 8 | (64 << 16);
    regs['h06] = 32'h0001_1111;
    regs['h07] = 64 | (64 << 16);
    regs['h08] = 64 | (64 << 16);
    regs['h09] = 64;
    regs['h0A] = job.uniq | (job.conf_scale << 8);
    regs['h0C] = int'(job.left_base[31:0]);
    regs['h0D] = int'(job.left_base[39:32]);
    regs['h0E] = int'(job.left_base[31:0]);
    regs['h0F] = int'(job.left_base[39:32]);
    regs['h10] = job.img_stride;
    regs['h12] = int'(job.disp_base[31:0]);
    regs['h13] = int'(job.disp_base[39:32]);
    regs['h14] = job.disp_stride;
    regs['h16] = int'(job.conf_base[31:0]);
    regs['h17] = int'(job.conf_base[39:32]);
    regs['h18] = job.conf_stride;
    regs['h1A] = int'(job.scratch_base[31:0]);
    regs['h1B] = int'(job.scratch_base[39:32]);
    for (int entry = 0; entry < SpatialEntries; entry++) begin
      regs['h20+entry/4] |= int'(spatial_value(job, entry)) << (8 * (entry % 4));
    end
    for (int entry = 0; entry < RangeEntries; entry++) begin
      regs['h30+entry/4] |= int'(range_value(job, entry)) << (8 * (entry % 4));
    end
    regs['h1C] = dgv_dpi_scratch_size(regs);
  endfunction

  function automatic job_desc_t make_desc(job_t job, int scratch_size);
    job_desc_t desc;
    desc              = '0;
    desc.job_id       = 16'h1234;
    desc.width        = XWidth'(job.width);
    desc.height       = YWidth'(job.height);
    desc.algorithm    = AlgoBlock;
    desc.levels       = 3'd1;
    desc.half_res     = 1'(job.half);
    desc.median_en    = 1'(job.median);
    desc.disp_range   = 8'(job.disp_range);
    desc.iterations   = 6'd4;
    desc.uniq_thresh  = 8'(job.uniq);
    desc.conf_scale   = 8'(job.conf_scale);
    desc.left_base    = job.left_base;
    desc.right_base   = job.left_base;
    desc.img_stride   = StrideWidth'(job.img_stride);
    desc.disp_base    = job.disp_base;
    desc.disp_stride  = StrideWidth'(job.disp_stride);
    desc.conf_base    = job.conf_base;
    desc.conf_stride  = StrideWidth'(job.conf_stride);
    desc.scratch_base = job.scratch_base;
    desc.scratch_size = ScratchSizeWidth'(scratch_size);
    for (int entry = 0; entry < SpatialEntries; entry++) begin
      desc.spatial_lut[entry] = spatial_value(job, entry);
    end
    for (int entry = 0; entry < RangeEntries; entry++) begin
      desc.range_lut[entry] = range_value(job, entry);
    end
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory image
  // ---------------------------------------------------------------------------
  // A block-based job with one level has no boundary buffers or seed maps, so
  // the raw disparity region starts at the scratch base. The confidence region
  // follows on the next 4 KB boundary.
  function automatic void load_memory(job_t job, addr_t raw_base);
    int    level_width = (job.half != 0) ? (job.width + 1) / 2 : job.width;
    int    level_height = (job.half != 0) ? (job.height + 1) / 2 : job.height;
    int    disp_row = pad16(2 * level_width);
    int    conf_row = pad16(level_width);
    addr_t conf_region;

    conf_region = raw_base + (addr_t'(disp_row * level_height) + PageBytes - 1) / PageBytes * PageBytes;
    u_mem.clear_regions();
    u_mem.clear_writes();

    // Guide image, padding bytes random
    for (int y = 0; y < job.height; y++) begin
      addr_t row = job.left_base + addr_t'(y * job.img_stride);
      for (int x = 0; x < job.img_stride; x++) begin
        u_mem.put_byte(row + addr_t'(x), (x < job.width) ? 8'(dgv_dpi_scene_pixel(0, x, y
                       )) : 8'($urandom));
      end
      u_mem.allow_read(row, row + addr_t'(pad16(job.width)));
    end

    // Raw maps of level f, padding bytes random
    for (int y = 0; y < level_height; y++) begin
      addr_t disp_address = raw_base + addr_t'(y * disp_row);
      addr_t conf_address = conf_region + addr_t'(y * conf_row);
      for (int x = 0; x < disp_row / 2; x++) begin
        int value = (x < level_width) ? dgv_dpi_raw_disp(x, y) : int'($urandom);
        u_mem.put_byte(disp_address + addr_t'(2 * x), 8'(value));
        u_mem.put_byte(disp_address + addr_t'(2 * x + 1), 8'(value >> 8));
      end
      for (int x = 0; x < conf_row; x++) begin
        u_mem.put_byte(conf_address + addr_t'(x), (x < level_width) ? 8'(dgv_dpi_raw_conf(x, y
                       )) : 8'($urandom));
      end
    end
    u_mem.allow_read(raw_base, raw_base + addr_t'(disp_row * level_height));
    u_mem.allow_read(conf_region, conf_region + addr_t'(conf_row * level_height));

    // Final maps start from a pattern, so that a missed write shows
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.disp_stride; x++) begin
        u_mem.put_byte(job.disp_base + addr_t'(y * job.disp_stride) + addr_t'(x), 8'hA5);
      end
      for (int x = 0; x < job.conf_stride; x++) begin
        u_mem.put_byte(job.conf_base + addr_t'(y * job.conf_stride) + addr_t'(x), 8'h5A);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison with the model
  // ---------------------------------------------------------------------------
  function automatic void compare(job_t job, string name);
    int mismatches = 0;
    int invalid = 0;
    int cluster = 0;
    int bytes = 0;
    int pixel_bytes = 3 * job.width * job.height;

    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        addr_t disp_address = job.disp_base + addr_t'(y * job.disp_stride) + addr_t'(2 * x);
        addr_t conf_address = job.conf_base + addr_t'(y * job.conf_stride) + addr_t'(x);
        int    disp = int'({u_mem.get_byte(disp_address + 1), u_mem.get_byte(disp_address)});
        int    conf = int'(u_mem.get_byte(conf_address));
        int    expected_disp = dgv_dpi_disp(x, y);
        int    expected_conf = dgv_dpi_conf(x, y);
        if (disp != expected_disp || conf != expected_conf) begin
          if (mismatches < 10) begin
            $error("%s: pixel (%0d, %0d) disparity %h confidence %0d, model %h %0d", name, x, y,
                   disp, conf, expected_disp, expected_conf);
          end
          mismatches++;
        end
        if (u_mem.write_count(
                disp_address
            ) != 1 || u_mem.write_count(
                disp_address + 1
            ) != 1 || u_mem.write_count(
                conf_address
            ) != 1) begin
          if (mismatches < 10) begin
            $error("%s: pixel (%0d, %0d) written %0d, %0d and %0d times", name, x, y,
                   u_mem.write_count(disp_address), u_mem.write_count(disp_address + 1),
                   u_mem.write_count(conf_address));
          end
          mismatches++;
        end
        if (expected_disp == 'hFFFF) begin
          invalid++;
          // A valid centre that the median turns invalid lies in a cluster
          if (job.half == 0 && job.median != 0 && dgv_dpi_raw_disp(
                  x, y
              ) != 'hFFFF && dgv_dpi_raw_conf(
                  x, y
              ) >= job.uniq) begin
            cluster++;
          end
        end
      end
    end
    bytes = u_mem.written.num();
    if (bytes != pixel_bytes) begin
      $error("%s: %0d bytes written, the maps have %0d", name, bytes, pixel_bytes);
      mismatches++;
    end
    $display("%s: %0dx%0d half %0d median %0d threshold %0d lut %0d: %0d invalid, %0d by clusters",
             name, job.width, job.height, job.half, job.median, job.uniq, job.lut, invalid,
             cluster);
    $display("%s: %0d read bursts (%0d out of order, %0d interleaved beats), %0d write bursts",
             name, u_mem.read_bursts, u_mem.reordered, u_mem.interleaved, u_mem.write_bursts);
    if (mismatches != 0) begin
      $error("%s: %0d mismatches", name, mismatches);
      failures++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Job run
  // ---------------------------------------------------------------------------
  bit filter_done;
  bit upsample_done;

  initial
    forever begin
      @(posedge clk);
      if (filter_ctrl.done) begin
        filter_done = 1'b1;
      end
      if (upsample_ctrl.done) begin
        upsample_done = 1'b1;
      end
    end

  task automatic start_units(job_desc_t desc, addr_t raw_base);
    filter_done   = 1'b0;
    upsample_done = 1'b0;
    @(posedge clk);
    filter_ctrl.desc          <= desc;
    filter_ctrl.raw_base      <= raw_base;
    upsample_ctrl.desc        <= desc;
    upsample_ctrl.raw_base    <= raw_base;
    filter_ctrl.start_valid   <= 1'b1;
    upsample_ctrl.start_valid <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!filter_ctrl.start_ready);
        filter_ctrl.start_valid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!upsample_ctrl.start_ready);
        upsample_ctrl.start_valid <= 1'b0;
      end
    join
  endtask

  task automatic flush_units();
    u_mem.allow_withdraw = 1'b1;
    filter_ctrl.flush   <= 1'b1;
    upsample_ctrl.flush <= 1'b1;
    do @(posedge clk); while (!(filter_ctrl.idle && upsample_ctrl.idle));
    filter_ctrl.flush   <= 1'b0;
    upsample_ctrl.flush <= 1'b0;
    @(posedge clk);
    u_mem.allow_withdraw = 1'b0;
  endtask

  task automatic run_job(job_t job, string name, int flush_at);
    int        regs     [Regs];
    int        reason;
    job_desc_t desc;
    addr_t     raw_base;
    longint    started;

    make_regs(job, regs);
    reason = dgv_dpi_check_desc(regs);
    if (reason != 0) begin
      $fatal(1, "%s: the model rejects the descriptor with reason %0d", name, reason);
    end
    dgv_dpi_run(regs, 0);
    if (dgv_dpi_disp(0, 0) < 0) begin
      $fatal(1, "%s: the model did not run", name);
    end
    raw_base = job.scratch_base;
    desc = make_desc(job, regs['h1C]);
    load_memory(job, raw_base);

    if (flush_at > 0) begin
      start_units(desc, raw_base);
      repeat (flush_at) @(posedge clk);
      if ((job.half != 0) ? upsample_done : filter_done) begin
        $error("%s: the job ended before the flush at %0d cycles", name, flush_at);
        failures++;
      end
      flush_units();
      $display("%s: flushed after %0d cycles", name, flush_at);
      load_memory(job, raw_base);
    end

    started = cycle;
    start_units(desc, raw_base);
    while (!(filter_done && upsample_done)) begin
      @(posedge clk);
      if (cycle - started > longint'(JobCycles)) begin
        $fatal(1, "%s: no done after %0d cycles", name, JobCycles);
      end
    end
    repeat (50) @(posedge clk);
    $display("%s: done after %0d cycles", name, cycle - started);
    compare(job, name);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    job_t job;
    int   flush_at;

    if (!$value$plusargs("verilator+seed+%d", seed) && !$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    failures                  = 0;
    filter_ctrl.start_valid   = 1'b0;
    filter_ctrl.flush         = 1'b0;
    upsample_ctrl.start_valid = 1'b0;
    upsample_ctrl.flush       = 1'b0;
    rst_n                     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    u_mem.read_latency_min = plusarg("latency_min", 1);
    u_mem.read_latency_max = plusarg("latency_max", 80);
    u_mem.ready_percent    = plusarg("ready_percent", 70);
    u_mem.data_percent     = plusarg("data_percent", 80);
    job                    = make_job();
    dgv_dpi_scene(seed, job.kind, job.width, job.height, job.disp_range - 1);
    flush_at = plusarg("flush_at", 0);
    run_job(job, "job 1", flush_at);

    if (plusarg("second", 0) != 0) begin
      job.half = 1 - job.half;
      job.lut  = 1 - job.lut;
      run_job(job, "job 2", 0);
    end

    if (failures != 0) begin
      $fatal(1, "%0d jobs failed", failures);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
