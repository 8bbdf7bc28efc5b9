// =============================================================================
// dgv_np_prefetch.sv
// Norm ring prefetch timing
// =============================================================================

// The core and every group run one copy each. The core's gates the launch,
// and each group's reads its own ring with the same timing, ChainHops + 1
// cycles later.
module dgv_np_prefetch #(
    parameter  int Chunks     = 2,
    localparam int ChunkWidth = (Chunks > 1) ? $clog2(Chunks) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  plan_valid,
    input  logic                  plan_prefetch,
    input  logic                  launch,
    input  logic                  sample,
    output logic                  reading,
    output logic [ChunkWidth-1:0] read_chunk,
    output logic                  arrived,
    output logic [ChunkWidth-1:0] arrived_chunk,
    output logic                  ready
);

  // The next zigzag's entry is read after the current one has sampled
  logic hold;
  logic requested;
  logic start_read;

  assign start_read = plan_valid && plan_prefetch && !hold && !requested && !launch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold      <= 1'b0;
      requested <= 1'b0;
      reading   <= 1'b0;
      ready     <= 1'b0;
      arrived   <= 1'b0;
    end else begin
      if (launch) begin
        hold <= 1'b1;
      end else if (sample) begin
        hold <= 1'b0;
      end
      if (launch) begin
        requested <= 1'b0;
      end else if (start_read) begin
        requested <= 1'b1;
      end
      if (start_read) begin
        reading    <= 1'b1;
        read_chunk <= '0;
      end else if (reading) begin
        read_chunk <= read_chunk + 1;
        if (read_chunk == ChunkWidth'(Chunks - 1)) begin
          reading <= 1'b0;
        end
      end
      arrived       <= reading;
      arrived_chunk <= read_chunk;
      if (launch) begin
        ready <= 1'b0;
      end else if (arrived && (arrived_chunk == ChunkWidth'(Chunks - 1))) begin
        ready <= 1'b1;
      end
    end
  end

endmodule
