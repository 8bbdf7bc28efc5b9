// =============================================================================
// dgv_np_north_copy_checker.sv
// Store checks on the north border copy
// =============================================================================

// The copy takes the beat through a chain of its own, so it must hold the beat
// of group 0 and write and read in the cycles of group 0's south copy. A
// second-pass beat that the PEs do not bypass must read a word that the first
// pass of its own zigzag has written.
module dgv_np_north_copy_checker
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  /* verilator lint_off UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !u_core.groups_ready);

  // ---------------------------------------------------------------------------
  // Beats of the copy and of group 0
  // ---------------------------------------------------------------------------
  np_beat_t copy_s2;
  np_beat_t copy_write_beat;
  np_beat_t group_s2;
  np_beat_t group_s4;
  np_beat_t group_write_beat;

  assign copy_s2          = u_north_copy.beat_s2;
  assign copy_write_beat  = u_north_copy.beat_write;
  assign group_s2         = g_group[0].u_group.beat_s2;
  assign group_s4         = g_group[0].u_group.beat_s4;
  assign group_write_beat = g_group[0].u_group.beat_write;

  a_copy_beat :
  assert property ((copy_s2.valid == group_s2.valid) && (!copy_s2.valid || (copy_s2 == group_s2))
                   && (copy_write_beat.valid == group_write_beat.valid)
                   && (!copy_write_beat.valid || (copy_write_beat == group_write_beat)))
  else $error("the north copy and group 0 hold different beats");

  // The copy writes and reads in the cycles of group 0's south copy
  a_copy_enables :
  assert property ((u_north_copy.copy_write == g_group[0].u_group.copy_write)
                   && (u_north_copy.copy_read == g_group[0].u_group.copy_read)
                   && (!u_north_copy.copy_read
                       || (u_north_copy.copy_addr == g_group[0].u_group.copy_addr)))
  else $error("the north copy and the south copy of group 0 write or read in different cycles");

  // Every second-pass beat at stage 4 takes the word of its own read
  logic                    read_q;
  logic [DispIdxWidth-1:0] read_addr_q;

  always_ff @(posedge clk) begin
    read_q      <= u_north_copy.copy_read;
    read_addr_q <= u_north_copy.copy_addr;
  end

  a_copy_read :
  assert property (group_s4.valid && group_s4.second |-> read_q && (read_addr_q == group_s4.d))
  else $error("group 0 took a north copy word that its beat did not read");

  // ---------------------------------------------------------------------------
  // Reads after the first pass
  // ---------------------------------------------------------------------------
  // The index within the pass follows the PE's own count, so the first
  // PeBypassBeats beats of a second pass are the ones that the PEs bypass.
  logic [     MaxDisp-1:0] written;
  logic [DispIdxWidth-1:0] index_s2;
  logic [DispIdxWidth-1:0] index_q;
  logic                    second_q;
  logic                    bypass_s3;

  assign index_s2 = (copy_s2.first || (copy_s2.second && !second_q)) ? '0 : index_q + 1'b1;

  always_ff @(posedge clk) begin
    if (copy_s2.valid) begin
      index_q  <= index_s2;
      second_q <= copy_s2.second;
    end
    bypass_s3 <= copy_s2.second && (index_s2 < DispIdxWidth'(PeBypassBeats));
  end

  // A zigzag's first write-back starts its set of written words
  always_ff @(posedge clk) begin
    if (!u_north_copy.rst_n) begin
      written <= '0;
    end else if (u_north_copy.copy_write) begin
      written <= (copy_write_beat.first ? '0 : written) | (MaxDisp'(1) << copy_write_beat.d);
    end
  end

  a_copy_written :
  assert property (u_north_copy.copy_read && !bypass_s3 |-> written[u_north_copy.copy_addr])
  else $error("north copy word %0d read before its first-pass write", u_north_copy.copy_addr);

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind dgv_np_array dgv_np_north_copy_checker u_north_copy_checker (
    .clk  (clk),
    .rst_n(rst_n)
);
