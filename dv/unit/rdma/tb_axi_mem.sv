// =============================================================================
// tb_axi_mem.sv
// Behavioural AXI4 slave memory with random timing
// =============================================================================

// Reads take their data when AR is accepted. A write is applied when its B
// response is raised, so a read that overtakes a write in flight sees the old
// bytes. Bursts that start in an error window answer SLVERR or DECERR, and
// erroneous writes are dropped.
module tb_axi_mem
  import dgv_pkg::*;
  import tb_dma_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
          dgv_axi_if axi
);

  // ---------------------------------------------------------------------------
  // Settings, changed by the testbench between phases
  // ---------------------------------------------------------------------------
  int           ar_ready_percent = 70;
  int           aw_ready_percent = 70;
  int           w_ready_percent = 70;
  int           r_valid_percent = 80;
  int           b_valid_percent = 80;
  int           read_latency_min = 1;
  int           read_latency_max = 60;
  int           write_latency_min = 1;
  int           write_latency_max = 60;
  bit           interleave = 1'b1;

  // Statistics
  int           reads_outstanding;
  int           writes_outstanding;
  int           max_reads_outstanding;
  int           reordered_bursts;
  int           interleaved_beats;
  int           ar_accepted;
  int           r_beats;
  int           w_beats;

  longint       cycle;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic   [7:0] memory                 [addr_t];

  function automatic logic [7:0] memory_byte(addr_t address);
    return memory.exists(address) ? memory[address] : initial_byte(address);
  endfunction

  function automatic beat_data_t memory_beat(addr_t address);
    beat_data_t beat;
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      beat[lane*8+:8] = memory_byte(address + addr_t'(lane));
    end
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int                    beats;
    int                    sent;
    longint                due;
    longint                order;
    logic [1:0]            resp;
    beat_data_t            data[MaxBurstBeats];
  } read_burst_t;

  typedef struct {
    addr_t      address;
    int         beats;
    longint     due;
    logic [1:0] resp;
    beat_data_t data[MaxBurstBeats];
    beat_strb_t strb[MaxBurstBeats];
  } write_burst_t;

  read_burst_t  reads      [$];
  write_burst_t responses  [$];
  addr_t        aw_address [$];
  int           aw_beats   [$];
  beat_data_t   w_data     [$];
  beat_strb_t   w_strb     [$];
  bit           w_last     [$];
  longint       read_order;

  // Burst of the beat on R, by its order number, or -1
  longint       shown;

  function automatic int latency(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Legal burst of 16-byte beats inside one 4 KB page
  function automatic void check_burst(string channel, addr_t address, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot);
    if (address[3:0] != 0 || size != 3'd4 || burst != 2'b01 || len > 8'd15) begin
      $error("%s burst at %h len %0d size %0d type %0d is illegal", channel, address, len, size,
             burst);
    end
    if (lock || cache != 4'b0011 || prot != 3'b000) begin
      $error("%s burst at %h has lock %0b cache %b prot %b", channel, address, lock, cache, prot);
    end
    if (int'(address[11:0]) + (int'(len) + 1) * BeatBytes > PageBytes) begin
      $error("%s burst at %h len %0d crosses 4 KB", channel, address, len);
    end
  endfunction

  function automatic int find_read(longint order);
    foreach (reads[index]) begin
      if (reads[index].order == order) return index;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  function automatic bit oldest_of_id(int index);
    for (int earlier = 0; earlier < index; earlier++) begin
      if (reads[earlier].id == reads[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic read_cycle();
    int          candidates[$];
    int          pick;
    int          index;
    read_burst_t burst;
    addr_t       address;

    // AR accepted in the cycle that just ended
    if (axi.arvalid && axi.arready) begin
      address = axi.araddr;
      check_burst("AR", address, axi.arlen, axi.arsize, axi.arburst, axi.arlock, axi.arcache,
                  axi.arprot);
      burst.id    = axi.arid;
      burst.beats = int'(axi.arlen) + 1;
      burst.sent  = 0;
      burst.due   = cycle + longint'(latency(read_latency_min, read_latency_max));
      burst.order = read_order++;
      burst.resp  = burst_response(address);
      for (int beat = 0; beat < burst.beats; beat++) begin
        burst.data[beat] = memory_beat(address + addr_t'(beat * BeatBytes));
      end
      reads.push_back(burst);
      ar_accepted++;
    end

    // Beat taken in the cycle that just ended
    if (axi.rvalid && axi.rready) begin
      r_beats++;
      index = find_read(shown);
      reads[index].sent++;
      if (reads[index].sent == reads[index].beats) begin
        reads.delete(index);
        shown = -1;
      end
    end

    reads_outstanding = reads.size();
    if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;

    // Next beat, unless the one shown is still waiting
    if (!(axi.rvalid && !axi.rready)) begin
      axi.rvalid <= 1'b0;
      index = find_read(shown);
      if (index >= 0 && reads[index].sent > 0 && !interleave) begin
        pick = index;
      end else begin
        foreach (reads[candidate]) begin
          if (reads[candidate].due <= cycle && oldest_of_id(candidate)) begin
            candidates.push_back(candidate);
          end
        end
        pick = (candidates.size() > 0) ? candidates[$urandom_range(candidates.size()-1)] : -1;
      end
      if (pick >= 0 && chance(r_valid_percent)) begin
        if (index >= 0 && index != pick && reads[index].sent > 0) interleaved_beats++;
        if (reads[pick].sent == 0 && pick > 0 && reads[0].sent == 0) reordered_bursts++;
        shown = reads[pick].order;
        axi.rvalid <= 1'b1;
        axi.rid    <= reads[pick].id;
        axi.rdata  <= reads[pick].data[reads[pick].sent];
        axi.rresp  <= reads[pick].resp;
        axi.rlast  <= (reads[pick].sent == reads[pick].beats - 1);
      end
    end

    axi.arready <= chance(ar_ready_percent);
  endtask

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  task automatic write_cycle();
    int           beats_to_last;
    write_burst_t burst;

    if (axi.awvalid && axi.awready) begin
      check_burst("AW", axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awlock, axi.awcache,
                  axi.awprot);
      if (axi.awid != '0) $error("AW ID %0d is not 0", axi.awid);
      aw_address.push_back(axi.awaddr);
      aw_beats.push_back(int'(axi.awlen) + 1);
      writes_outstanding++;
    end

    if (axi.wvalid && axi.wready) begin
      w_data.push_back(axi.wdata);
      w_strb.push_back(axi.wstrb);
      w_last.push_back(axi.wlast);
      w_beats++;
    end

    // A burst is complete once AW and the beats up to wlast have arrived
    beats_to_last = 0;
    foreach (w_last[index]) begin
      if (w_last[index]) begin
        beats_to_last = index + 1;
        break;
      end
    end
    if (aw_address.size() > 0 && beats_to_last > 0) begin
      burst.address = aw_address.pop_front();
      burst.beats   = aw_beats.pop_front();
      if (beats_to_last != burst.beats) begin
        $error("wlast after %0d beats of a %0d-beat write at %h", beats_to_last, burst.beats,
               burst.address);
      end
      for (int beat = 0; beat < beats_to_last; beat++) begin
        if (beat < MaxBurstBeats) begin
          burst.data[beat] = w_data[0];
          burst.strb[beat] = w_strb[0];
        end
        void'(w_data.pop_front());
        void'(w_strb.pop_front());
        void'(w_last.pop_front());
      end
      burst.resp = burst_response(burst.address);
      burst.due  = cycle + longint'(latency(write_latency_min, write_latency_max));
      responses.push_back(burst);
    end

    // B response taken in the cycle that just ended
    if (axi.bvalid && axi.bready) begin
      void'(responses.pop_front());
      writes_outstanding--;
    end

    // The write lands when its response is raised
    if (!(axi.bvalid && !axi.bready)) begin
      axi.bvalid <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= cycle && chance(b_valid_percent)) begin
        if (responses[0].resp == RespOkay) begin
          for (int beat = 0; beat < responses[0].beats; beat++) begin
            for (int lane = 0; lane < AxiStrbWidth; lane++) begin
              if (responses[0].strb[beat][lane]) begin
                memory[responses[0].address+addr_t'(beat*BeatBytes)+addr_t'(lane)] =
                    responses[0].data[beat][lane*8+:8];
              end
            end
          end
        end
        axi.bvalid <= 1'b1;
        axi.bid    <= '0;
        axi.bresp  <= responses[0].resp;
      end
    end

    axi.awready <= chance(aw_ready_percent);
    axi.wready  <= chance(w_ready_percent);
  endtask

  // ---------------------------------------------------------------------------
  // Clocked behaviour
  // ---------------------------------------------------------------------------
  // Everything before reset is forgotten, as the memory port is reset with the
  // block. Bytes already written stay.
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reads.delete();
        responses.delete();
        aw_address.delete();
        aw_beats.delete();
        w_data.delete();
        w_strb.delete();
        w_last.delete();
        shown              = -1;
        reads_outstanding  = 0;
        writes_outstanding = 0;
        axi.arready <= 1'b0;
        axi.rvalid  <= 1'b0;
        axi.awready <= 1'b0;
        axi.wready  <= 1'b0;
        axi.bvalid  <= 1'b0;
      end else begin
        read_cycle();
        write_cycle();
      end
      cycle++;
    end
  end

  initial begin
    cycle                 = 0;
    read_order            = 0;
    shown                 = -1;
    max_reads_outstanding = 0;
    reordered_bursts      = 0;
    interleaved_beats     = 0;
    ar_accepted           = 0;
    r_beats               = 0;
    w_beats               = 0;
    axi.arready           = 1'b0;
    axi.rvalid            = 1'b0;
    axi.awready           = 1'b0;
    axi.wready            = 1'b0;
    axi.bvalid            = 1'b0;
  end

endmodule
