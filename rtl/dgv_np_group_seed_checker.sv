// =============================================================================
// dgv_np_group_seed_checker.sv
// Parent term checks of one lane group
// =============================================================================

// A zigzag's parent terms arrive in the spare set after the zigzag before has
// moved its own set to the active one, and all three columns must be there
// when its first beat moves them in turn.
module dgv_np_group_seed_checker #(
    parameter int Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             seeded,
    input logic             term_valid,
    input logic [      1:0] term_column,
    input logic             swap,
    input logic             beat_valid,
    input logic             beat_first,
    input logic             beat_second,
    input logic [Width-1:0] active
);

  // A group takes its reset from a register chain, so its rst_n holds its
  // power-up value until the first clock edge
  /* verilator lint_off PROCASSINIT */
  logic settled = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Columns taken since the last swap
  // ---------------------------------------------------------------------------
  logic [2:0] written;
  logic [2:0] column_bit;

  assign column_bit = 3'b001 << term_column;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (swap) begin
      written <= term_valid ? column_bit : '0;
    end else if (term_valid) begin
      written <= written | column_bit;
    end
  end

  // ---------------------------------------------------------------------------
  // First-pass beats at stages 3 and 4
  // ---------------------------------------------------------------------------
  logic [1:0] first_pass;
  logic [1:0] first_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pass <= '0;
      first_beat <= '0;
    end else begin
      first_pass <= {first_pass[0], beat_valid && !beat_second && seeded};
      first_beat <= {first_beat[0], beat_valid && beat_first};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic in_first_pass;

  assign in_first_pass = (first_pass[0] && !first_beat[0]) || (first_pass[1] && !first_beat[1]);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !settled); a_terms_arrived :
  assert property (swap && seeded |-> written == 3'b111)
  else $error("a seeded zigzag's first beat found parent columns missing from the spare set");

  a_terms_column :
  assert property (term_valid |-> term_column <= 2'd2)
  else $error("parent term column out of range");

  a_terms_stable :
  assert property (in_first_pass |-> $stable(active))
  else $error("active parent terms changed while a seeded zigzag's first pass was in flight");

endmodule

bind dgv_np_group_seed dgv_np_group_seed_checker #(
    .Width($bits(active) + 1)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .seeded     (seeded),
    .term_valid (term_valid),
    .term_column(term_column),
    .swap       (swap),
    .beat_valid (beat_s2.valid),
    .beat_first (beat_s2.first),
    .beat_second(beat_s2.second),
    .active     ({active, left_odd})
);
