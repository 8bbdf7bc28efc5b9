// =============================================================================
// tb_w_scoreboard.sv
// Matches each AW to its client write and checks the W beats
// =============================================================================

module tb_w_scoreboard
  import dgv_pkg::*;
  import tb_dma_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
          dgv_axi_if axi
);

  // The AW shown now is new unless it was shown and not taken last cycle
  tb_write_t order          [$];
  int        beat_index;
  bit        aw_waiting;
  int        bursts_checked;
  int        beats_checked;

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        order.delete();
        beat_index = 0;
        aw_waiting = 1'b0;
      end else begin
        if (axi.awvalid && !aw_waiting) begin
          match_aw();
        end
        aw_waiting = axi.awvalid && !axi.awready;

        if (axi.wvalid && axi.wready) begin
          check_beat();
        end
      end
    end
  end

  // A write goes out in request order within its client, so only the oldest
  // unissued write of each client can match
  task automatic match_aw();
    bit seen  [int];
    int found;
    found = -1;
    foreach (unissued[index]) begin
      if (!seen.exists(unissued[index].client)) begin
        seen[unissued[index].client] = 1'b1;
        if (unissued[index].address == axi.awaddr
            && unissued[index].beats == int'(axi.awlen) + 1) begin
          found = index;
          break;
        end
      end
    end
    if (found < 0) begin
      $error("AW at %h len %0d matches no client's next write", axi.awaddr, axi.awlen);
      return;
    end
    order.push_back(unissued[found]);
    unissued.delete(found);
  endtask

  task automatic check_beat();
    tb_write_t write;
    if (order.size() == 0) begin
      $error("W beat before its AW");
      return;
    end
    write = order[0];
    if (axi.wdata !== write.data[beat_index] || axi.wstrb !== write.strb[beat_index]) begin
      $error("W beat %0d of client %0d write at %h: data or strobes differ", beat_index,
             write.client, write.address);
    end
    if (axi.wlast !== (beat_index == write.beats - 1)) begin
      $error("wlast %0b at beat %0d of %0d", axi.wlast, beat_index, write.beats);
    end
    beats_checked++;
    beat_index++;
    if (beat_index == write.beats) begin
      void'(order.pop_front());
      beat_index = 0;
      bursts_checked++;
    end
  endtask

  initial begin
    bursts_checked = 0;
    beats_checked  = 0;
    beat_index     = 0;
    aw_waiting     = 1'b0;
  end

endmodule
