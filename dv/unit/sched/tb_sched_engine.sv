// =============================================================================
// tb_sched_engine.sv  Behavioural engine for the scheduler testbench
// =============================================================================

// Takes up to two commands, works on the oldest for a random number of
// cycles and reports it done with a random update count. A flush drops
// every command and leaves idle after a few cycles.
module tb_sched_engine
  import dgv_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input int                max_cycles,
          dgv_tile_if.engine port
);

  localparam int Depth = 2;

  tile_cmd_t                  commands    [$];
  int                         held;
  int                         cycles_left;
  int                         flush_left;
  int                         released;
  logic                       ready;
  logic                       done;
  logic      [CountWidth-1:0] updates;

  assign port.cmd_ready = rst_n && ready && !port.flush;
  assign port.done      = done;
  assign port.updates   = updates;
  assign port.idle      = (held == 0) && (flush_left == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      commands.delete();
      released    <= 0;
      held        <= 0;
      cycles_left <= 0;
      flush_left  <= 0;
      ready       <= 1'b0;
      done        <= 1'b0;
      updates     <= '0;
    end else begin
      done <= 1'b0;

      if (port.flush) begin
        // In-flight work takes a few cycles to stop
        if (held != 0) begin
          flush_left <= $urandom_range(1, 6);
        end else if (flush_left != 0) begin
          flush_left <= flush_left - 1;
        end
        commands.delete();
        released <= 0;
        held     <= 0;
        ready    <= 1'b0;
      end else begin
        if (flush_left != 0) begin
          flush_left <= flush_left - 1;
        end

        // Oldest command, which can finish only once released
        if (commands.size() != 0) begin
          if (cycles_left == 0 && released + int'(port.proceed) > 0) begin
            void'(commands.pop_front());
            released    <= released + int'(port.proceed) - 1;
            done        <= 1'b1;
            updates     <= $urandom;
            cycles_left <= $urandom_range(1, max_cycles);
          end else begin
            if (cycles_left != 0) cycles_left <= cycles_left - 1;
            released <= released + int'(port.proceed);
          end
        end else begin
          released <= released + int'(port.proceed);
        end

        // New command
        if (port.cmd_valid && port.cmd_ready) begin
          if (commands.size() == 0) begin
            cycles_left <= $urandom_range(1, max_cycles);
          end
          commands.push_back(port.cmd);
        end
        held  <= commands.size();
        ready <= ($urandom_range(0, 3) != 0) && (commands.size() < Depth);
      end
    end
  end

endmodule
