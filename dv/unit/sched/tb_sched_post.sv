// =============================================================================
// tb_sched_post.sv  Behavioural post-pass unit for the scheduler testbench
// =============================================================================

// Takes a start when idle and not flushed, works for a random number of
// cycles and pulses done. A flush drops the pass and leaves idle after a few
// cycles.
module tb_sched_post
  import dgv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input int              max_cycles,
          dgv_post_if.post port
);

  int   cycles_left;
  int   flush_left;
  logic busy;
  logic done;
  logic ready;

  assign port.start_ready = rst_n && ready && !busy && !done && (flush_left == 0) && !port.flush;
  assign port.done        = done;
  assign port.idle        = !busy && !done && (flush_left == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_left <= 0;
      flush_left  <= 0;
      busy        <= 1'b0;
      done        <= 1'b0;
      ready       <= 1'b0;
    end else begin
      done  <= 1'b0;
      ready <= ($urandom_range(0, 2) != 0);
      if (port.flush) begin
        if (busy || done) flush_left <= $urandom_range(1, 6);
        else if (flush_left != 0) flush_left <= flush_left - 1;
        busy <= 1'b0;
      end else begin
        if (flush_left != 0) flush_left <= flush_left - 1;
        if (port.start_valid && port.start_ready) begin
          busy        <= 1'b1;
          cycles_left <= $urandom_range(0, max_cycles);
        end else if (busy) begin
          if (cycles_left == 0) begin
            busy <= 1'b0;
            done <= 1'b1;
          end else begin
            cycles_left <= cycles_left - 1;
          end
        end
      end
    end
  end

endmodule
