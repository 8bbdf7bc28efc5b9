// =============================================================================
// tb_nodeplane_pkg.sv
// Node-plane testbench: tiles, tags and expected costs
// =============================================================================

package tb_nodeplane_pkg;
  import dgv_pkg::*;

  typedef logic [NumEdges-1:0][1:0] side_t;

  typedef struct packed {
    int        id;
    int        level;
    int        x0;
    int        y0;
    int        cols;
    int        rows;
    int        core_x0;
    int        core_x1;
    int        core_y0;
    int        core_y1;
    out_kind_e out_kind;
    int        disp_range;
    int        iterations;
    int        slope;
    int        trunc;
    int        flush_after;
    side_t     side;
    int        level_width;
    int        level_height;
    int        outer_iter;
  } tile_t;

  // ---------------------------------------------------------------------------
  // Results gathered by the behavioural PE
  // ---------------------------------------------------------------------------
  int updates[int];
  int update_total;
  int zigzags;
  int intervals[$];
  int now_cycle;
  int tile_first_cycle;
  int step_intervals[$];
  int errors;

  function automatic int node_key(int x, int y);
    return x * 4096 + y;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %s", message);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
    if ($test$plusargs("STOP_AT_ERROR")) $fatal(1, "TEST FAILED at the first error");
  endfunction

  // Macro instances found under the store, by memory
  int message_macros;
  int cost_macros;
  int norm_macros;
  int other_macros;

  function automatic void count_macro(string path);
    if (has(path, "u_msgmem")) begin
      message_macros++;
    end else if (has(path, "u_cost")) begin
      cost_macros++;
    end else if (has(path, "u_norm")) begin
      norm_macros++;
    end else begin
      other_macros++;
    end
  endfunction

  function automatic bit has(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tags: every value a PE writes names its sender, edge, iteration and kind,
  // so a stale or misplaced read shows up as a mismatch
  // ---------------------------------------------------------------------------
  localparam int KindForward = 1;
  localparam int KindFinal = 2;
  localparam int KindNorm = 3;
  localparam int KindImport = 4;
  localparam int KindImportNorm = 5;

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic logic [15:0] tag(int kind, int x, int y, int edge_index, int iteration, int d);
    int unsigned value;
    value = mix(32'(kind) * 32'h9e3779b9 ^ 32'(x));
    value = mix(value ^ (32'(y) << 12) ^ (32'(edge_index) << 24));
    value = mix(value ^ (32'(iteration) << 8) ^ (32'(d) << 20));
    if (value[15:0] == 16'h0000) begin
      return 16'h0001;
    end
    return value[15:0];
  endfunction

  // Data cost within the range of each level
  function automatic int cost_of(int level, int x, int y, int d);
    int unsigned value;
    int          limit;
    case (level)
      0:       limit = 256;
      1:       limit = 1021;
      2:       limit = 4081;
      3:       limit = 16321;
      default: limit = 32768;
    endcase
    value = mix(32'(x) * 32'h85ebca6b ^ mix(32'(y) * 32'hc2b2ae35 ^ 32'(d) * 32'h27d4eb2f));
    return int'(value % 32'(limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Boundary records
  // ---------------------------------------------------------------------------
  // Overlap of the job, shared by every tile of a run
  int overlap;

  function automatic int record_beats(int disp);
    return (disp + 8) / 8;
  endfunction

  // Each helper reads a few fields of the whole tile
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int side_length(tile_t t, int edge_index);
    return (edge_index == 0 || edge_index == 2) ? t.cols : t.rows;
  endfunction

  // Tile edge node that receives an imported record at one position
  function automatic void receiver(tile_t t, int edge_index, int pos, output int x, output int y);
    x = t.x0 + pos;
    y = t.y0 + pos;
    case (edge_index)
      0:       y = t.y0;
      1:       x = t.x0 + t.cols - 1;
      2:       y = t.y0 + t.rows - 1;
      default: x = t.x0;
    endcase
  endfunction

  // Node whose last message on the edge is exported at one position
  function automatic void sender(tile_t t, int edge_index, int pos, output int x, output int y);
    x = t.x0 + pos;
    y = t.y0 + pos;
    case (edge_index)
      0:       y = t.y0 + overlap;
      1:       x = t.x0 + t.cols - overlap - 1;
      2:       y = t.y0 + t.rows - overlap - 1;
      default: x = t.x0 + overlap;
    endcase
  endfunction

  // Values entering a tile edge node across its border; value disp is the norm
  function automatic logic [MsgWidth-1:0] import_value(int x, int y, int edge_index, int index,
                                                       int disp);
    if (index == disp) begin
      return tag(KindImportNorm, x, y, edge_index, 0, 0);
    end
    return tag(KindImport, x, y, edge_index, 0, index);
  endfunction

  // Value of an export record: the sender's final message at its last
  // update, then its norm, then zero padding
  function automatic logic [MsgWidth-1:0] export_value(tile_t t, int edge_index, int pos,
                                                       int index);
    int x;
    int y;
    int last;
    if (index > t.disp_range) begin
      return '0;
    end
    sender(t, edge_index, pos, x, y);
    last = ((x + y) % 2 == 0) ? t.iterations - 1 : t.iterations;
    if (index == t.disp_range) begin
      return tag(KindNorm, x, y, edge_index, last, 0);
    end
    return tag(KindFinal, x, y, edge_index, last, index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int opposite(int edge_index);
    return (edge_index + 2) % 4;
  endfunction

  function automatic int step_x(int edge_index);
    return (edge_index == 1) ? 1 : (edge_index == 3) ? -1 : 0;
  endfunction

  function automatic int step_y(int edge_index);
    return (edge_index == 2) ? 1 : (edge_index == 0) ? -1 : 0;
  endfunction

endpackage
