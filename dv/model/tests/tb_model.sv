// =============================================================================
// tb_model.sv  DPI functions of the reference model seen from a simulator
// =============================================================================

module tb_model;

  import "DPI-C" function int dgv_dpi_check_desc(input int regs[128]);
  import "DPI-C" function int dgv_dpi_scratch_size(input int regs[128]);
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
  import "DPI-C" function int dgv_dpi_scene_truth(
    input int x,
    input int y
  );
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
  import "DPI-C" function int dgv_dpi_seed(
    input int level,
    input int x,
    input int y
  );
  import "DPI-C" function int dgv_dpi_cost(
    input int level,
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function void dgv_dpi_node_update(
    input int disp_range,
    input int slope,
    input int trunc,
    input int descending,
    input int cost[128],
    input int msg[512],
    input int norm[4],
    input int zero_mask,
    output int out_msg[512],
    output int out_norm[4],
    output int total[128]
  );
  import "DPI-C" function void dgv_dpi_select(
    input int disp_range,
    input int conf_scale,
    input int x_full,
    input int belief[128],
    output int disp,
    output int conf,
    output int seed
  );
  import "DPI-C" function int dgv_dpi_recip(input int disp_range);
  import "DPI-C" function void dgv_dpi_tile(
    input int regs[128],
    input int level,
    input int x0,
    input int y0,
    input int cols,
    input int rows,
    input int side_mask
  );
  import "DPI-C" function int dgv_dpi_tile_belief(
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function int dgv_dpi_tile_msg(
    input int x,
    input int y,
    input int edge_index,
    input int d
  );
  import "DPI-C" function int dgv_dpi_tile_norm(
    input int x,
    input int y,
    input int edge_index
  );
  import "DPI-C" function void dgv_dpi_set_result(
    input int x,
    input int y,
    input int disp
  );
  import "DPI-C" function int dgv_dpi_accuracy(input int tolerance_x16);
  import "DPI-C" function void dgv_dpi_trace_select(
    input int level,
    input int outer_iter,
    input int tile_col,
    input int tile_row
  );
  import "DPI-C" function int dgv_dpi_trace_found();
  import "DPI-C" function int dgv_dpi_trace_tile(input int field);
  import "DPI-C" function int dgv_dpi_trace_import(
    input int side,
    input int pos,
    input int index
  );
  import "DPI-C" function int dgv_dpi_trace_export(
    input int side,
    input int pos,
    input int index
  );
  import "DPI-C" function int dgv_dpi_trace_seed(
    input int px,
    input int py
  );
  import "DPI-C" function int dgv_dpi_trace_belief(
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function int dgv_dpi_trace_cost(
    input int x,
    input int y,
    input int d
  );
  import "DPI-C" function int dgv_dpi_boundary_value(
    input int level,
    input int parity,
    input int horizontal,
    input int border,
    input int tile,
    input int direction,
    input int position,
    input int index
  );

  int errors;

  task automatic expect_equal(string what, int got, int want);
    if (got != want) begin
      $display("ERROR: %s = %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register image: 96x48 hierarchical, N 2, L 32, T 8, no post-pass
  // ---------------------------------------------------------------------------
  int regs[128];

  task automatic build_regs();
    for (int i = 0; i < 128; i++) regs[i] = 0;
    regs[('h104-'h100)/4] = (48 << 16) | 96;
    regs[('h108-'h100)/4] = 2 | (2 << 4) | (1 << 12);
    regs[('h10C-'h100)/4] = (8 << 8) | 32;
    regs[('h110-'h100)/4] = (30 << 8) | (2 << 4) | 8;
    regs[('h114-'h100)/4] = (48 << 16) | 8;
    regs[('h118-'h100)/4] = 'h22222;
    regs[('h11C-'h100)/4] = (32 << 16) | 32;
    regs[('h124-'h100)/4] = 2 << 16;
    regs[('h128-'h100)/4] = 16 << 8;
    regs[('h140-'h100)/4] = 96;
    regs[('h150-'h100)/4] = 192;
    regs[('h160-'h100)/4] = 96;
  endtask

  initial begin
    int cost[128];
    int msg[512];
    int norm[4];
    int out_msg[512];
    int out_norm[4];
    int total[128];
    int disp;
    int conf;
    int seed;
    int scratch;
    int valid;

    // Node update: D(d) = |d - 7|, L 16, s 1, K 5, every edge zero
    for (int d = 0; d < 128; d++) cost[d] = (d < 16) ? ((d > 7) ? d - 7 : 7 - d) : 0;
    for (int i = 0; i < 512; i++) msg[i] = 1000;
    for (int j = 0; j < 4; j++) norm[j] = -3;
    dgv_dpi_node_update(16, 1, 5, 1, cost, msg, norm, 15, out_msg, out_norm, total);
    // out: 5 5 5 4 3 2 1 0 1 2 3 4 5 5 5 5, S 55, norm floor(55 / 16) = 3
    expect_equal("total[0]", total[0], 7);
    expect_equal("out_msg[1][0]", out_msg[128], 5);
    expect_equal("out_msg[2][6]", out_msg[256+6], 1);
    expect_equal("out_norm[3]", out_norm[3], 3);
    expect_equal("recip(48)", dgv_dpi_recip(48), 5461);

    // Selection of the totals: d* 7, frac 0, second 2, conf (2 * 16) >> 4
    dgv_dpi_select(16, 16, 100, total, disp, conf, seed);
    expect_equal("disp", disp, 112);
    expect_equal("conf", conf, 2);
    expect_equal("seed", seed, 7);

    // Descriptor check and a whole job
    build_regs();
    scratch = dgv_dpi_scratch_size(regs);
    expect_equal("check without scratch", dgv_dpi_check_desc(regs), 14);
    regs[('h170-'h100)/4] = scratch;
    expect_equal("check", dgv_dpi_check_desc(regs), 0);
    dgv_dpi_scene(11, 0, 96, 48, 32);
    if (dgv_dpi_scene_pixel(0, 10, 10) < 0 || dgv_dpi_scene_truth(95, 47) < -1) errors++;
    dgv_dpi_trace_select(0, 1, 1, 0);
    dgv_dpi_run(regs, 0);
    valid = 0;
    for (int y = 0; y < 48; y++) begin
      for (int x = 0; x < 96; x++) begin
        expect_equal("final equals raw", dgv_dpi_disp(x, y), dgv_dpi_raw_disp(x, y));
        expect_equal("final conf equals raw", dgv_dpi_conf(x, y), dgv_dpi_raw_conf(x, y));
        if (dgv_dpi_disp(x, y) != 'hFFFF) valid++;
        dgv_dpi_set_result(x, y, dgv_dpi_disp(x, y));
      end
    end
    if (valid < 96 * 48 * 3 / 4) errors++;
    if (dgv_dpi_seed(1, 5, 5) < 0 || dgv_dpi_seed(1, 5, 5) > 31) errors++;
    expect_equal("left-edge cost", dgv_dpi_cost(0, 2, 2, 20), 255);
    if (dgv_dpi_accuracy(16) < 900) errors++;

    // Traced first sweep of level-0 tile 1 (columns 30 to 61): it exports west from column 32
    // to the east import of tile 0, border 0 direction 1 at parity 1
    expect_equal("trace found", dgv_dpi_trace_found(), 1);
    expect_equal("trace x0", dgv_dpi_trace_tile(0), 30);
    expect_equal("trace west source", dgv_dpi_trace_tile(7), 1);
    expect_equal("trace seeded", dgv_dpi_trace_tile(8), 1);
    expect_equal("trace seed", dgv_dpi_trace_seed(16, 3), dgv_dpi_seed(1, 16, 3));
    expect_equal("trace cost", dgv_dpi_trace_cost(31, 2, 4), dgv_dpi_cost(0, 31, 2, 4));
    expect_equal("trace import", dgv_dpi_trace_import(1, 0, 32), 0);
    if (dgv_dpi_trace_belief(61, 47, 31) == -1) errors++;
    for (int index = 0; index <= 32; index++) begin
      expect_equal("export record", dgv_dpi_trace_export(3, 5, index) & 'hFFFF,
                   dgv_dpi_boundary_value(0, 1, 0, 0, 0, 1, 5, index));
    end

    // One tile: the model's beliefs are the totals of each node's last update
    dgv_dpi_tile(regs, 0, 8, 4, 6, 5, 15);
    if (dgv_dpi_tile_belief(8, 4, 0) == -1 || dgv_dpi_tile_msg(13, 8, 3, 31) == -1) errors++;
    expect_equal("outside the tile", dgv_dpi_tile_norm(14, 4, 0), -1);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
