// =============================================================================
// tb_post_mem.sv
// Behavioural memory behind read and write client ports
// =============================================================================

// Each read burst gets its own random latency, so bursts finish out of order,
// and the beats of due bursts interleave at random. Writes are applied beat by
// beat and answered in request order after a random delay. Protocol errors
// and accesses outside the regions the testbench allows are reported with
// $error.
module tb_post_mem
  import dgv_pkg::*;
#(
    parameter int NumRead  = 2,
    parameter int NumWrite = 2,
    parameter int TagWidth = 8
) (
    input logic         clk,
    input logic         rst_n,
          dgv_rd_if.dma rd   [ NumRead],
          dgv_wr_if.dma wr   [NumWrite]
);

  // ---------------------------------------------------------------------------
  // Settings, set by the testbench before a job
  // ---------------------------------------------------------------------------
  int           read_latency_min = 1;
  int           read_latency_max = 80;
  int           write_latency_min = 1;
  int           write_latency_max = 40;
  int           ready_percent = 70;
  int           data_percent = 80;
  bit           allow_withdraw = 1'b0;

  // Statistics
  int           read_bursts;
  int           write_bursts;
  int           reordered;
  int           interleaved;
  int           max_in_flight;
  longint       cycle;

  // ---------------------------------------------------------------------------
  // Storage and allowed regions
  // ---------------------------------------------------------------------------
  logic   [7:0] memory                 [addr_t];
  int           written                [addr_t];

  typedef struct {
    addr_t low;
    addr_t high;
  } region_t;

  region_t read_regions[$];

  function automatic void put_byte(addr_t address, logic [7:0] value);
    memory[address] = value;
  endfunction

  function automatic logic [7:0] get_byte(addr_t address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  function automatic int write_count(addr_t address);
    return written.exists(address) ? written[address] : 0;
  endfunction

  function automatic void clear_writes();
    written.delete();
  endfunction

  function automatic void allow_read(addr_t low, addr_t high);
    read_regions.push_back('{low: low, high: high});
  endfunction

  function automatic void clear_regions();
    read_regions.delete();
  endfunction

  function automatic bit readable(addr_t address);
    foreach (read_regions[index]) begin
      if (address >= read_regions[index].low && address < read_regions[index].high) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int random_between(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  // Request rules shared by both directions
  function automatic void check_request(string kind, int client, addr_t address, int beats);
    if (address[3:0] != 4'h0) begin
      $error("%s client %0d: request address %h not 16-byte aligned", kind, client, address);
    end
    if (beats < 1 || beats > MaxBurstBeats) begin
      $error("%s client %0d: request of %0d beats", kind, client, beats);
    end
    if ((int'(address[11:4]) + beats) > 256) begin
      $error("%s client %0d: request at %h of %0d beats crosses 4 KB", kind, client, address,
             beats);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read clients
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < NumRead; client++) begin : g_read
    typedef struct {
      addr_t               address;
      int                  beats;
      int                  sent;
      longint              due;
      longint              order;
      logic [TagWidth-1:0] tag;
    } burst_t;

    burst_t                bursts     [$];
    longint                order;
    int                    last_pick;
    logic                  held_valid;
    addr_t                 held_addr;
    logic   [         4:0] held_beats;
    logic   [TagWidth-1:0] held_tag;

    initial
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          rd[client].req_ready  <= 1'b0;
          rd[client].data_valid <= 1'b0;
          bursts.delete();
          held_valid = 1'b0;
          last_pick  = -1;
        end else begin
          // Request stability while not taken
          if (held_valid && !allow_withdraw && !(rd[client].req_valid && rd[client].req_addr == held_addr
            && rd[client].req_beats == held_beats && rd[client].req_tag == held_tag)) begin
            $error("read client %0d: request changed or withdrawn before it was taken", client);
          end
          held_valid = rd[client].req_valid && !rd[client].req_ready;
          held_addr  = rd[client].req_addr;
          held_beats = rd[client].req_beats;
          held_tag   = rd[client].req_tag;

          if (rd[client].req_valid && rd[client].req_ready) begin
            automatic burst_t burst;
            check_request("read", client, rd[client].req_addr, int'(rd[client].req_beats));
            burst.address = rd[client].req_addr;
            burst.beats   = int'(rd[client].req_beats);
            burst.sent    = 0;
            burst.due     = cycle + longint'(random_between(read_latency_min, read_latency_max));
            burst.order   = order;
            burst.tag     = rd[client].req_tag;
            order++;
            bursts.push_back(burst);
            read_bursts++;
            if (bursts.size() > max_in_flight) begin
              max_in_flight = bursts.size();
            end
          end
          rd[client].req_ready  <= ($urandom_range(99) < ready_percent);

          // One beat a cycle from a random burst that is due
          rd[client].data_valid <= 1'b0;
          if (bursts.size() != 0) begin
            automatic int due[$];
            foreach (bursts[index]) begin
              if (bursts[index].due <= cycle) begin
                due.push_back(index);
              end
            end
            if (due.size() != 0) begin
              automatic int                       pick;
              automatic addr_t                    address;
              automatic logic  [AxiDataWidth-1:0] beat;
              pick = due[$urandom_range(due.size()-1)];
              if (bursts[pick].order != bursts[0].order && bursts[pick].sent == 0) begin
                reordered++;
              end
              if (last_pick >= 0 && pick != last_pick) begin
                interleaved++;
              end
              address = bursts[pick].address + addr_t'(16 * bursts[pick].sent);
              for (int lane = 0; lane < BeatBytes; lane++) begin
                if (!readable(address + addr_t'(lane))) begin
                  $error("read client %0d: byte %h is outside the readable regions", client,
                         address + addr_t'(lane));
                end
                beat[lane*8+:8] = get_byte(address + addr_t'(lane));
              end
              rd[client].data_valid <= 1'b1;
              rd[client].data       <= beat;
              rd[client].data_tag   <= bursts[pick].tag;
              bursts[pick].sent++;
              rd[client].data_last <= (bursts[pick].sent == bursts[pick].beats);
              if (bursts[pick].sent == bursts[pick].beats) begin
                bursts.delete(pick);
                last_pick = -1;
              end else begin
                last_pick = pick;
              end
            end
          end
        end
      end
  end

  // ---------------------------------------------------------------------------
  // Write clients
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < NumWrite; client++) begin : g_write
    typedef struct {
      addr_t               address;
      int                  beats;
      logic [TagWidth-1:0] tag;
    } request_t;

    typedef struct {
      longint              due;
      logic [TagWidth-1:0] tag;
    } response_t;

    request_t                 requests   [$];
    response_t                responses  [$];
    int                       beat;
    logic                     held_valid;
    addr_t                    held_addr;
    logic      [         4:0] held_beats;
    logic      [TagWidth-1:0] held_tag;

    initial
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          wr[client].req_ready  <= 1'b0;
          wr[client].data_ready <= 1'b0;
          wr[client].done_valid <= 1'b0;
          requests.delete();
          responses.delete();
          beat       = 0;
          held_valid = 1'b0;
        end else begin
          if (held_valid && !allow_withdraw && !(wr[client].req_valid && wr[client].req_addr == held_addr
            && wr[client].req_beats == held_beats && wr[client].req_tag == held_tag)) begin
            $error("write client %0d: request changed or withdrawn before it was taken", client);
          end
          held_valid = wr[client].req_valid && !wr[client].req_ready;
          held_addr  = wr[client].req_addr;
          held_beats = wr[client].req_beats;
          held_tag   = wr[client].req_tag;

          if (wr[client].req_valid && wr[client].req_ready) begin
            check_request("write", client, wr[client].req_addr, int'(wr[client].req_beats));
            requests.push_back('{address: wr[client].req_addr, beats: int'(wr[client].req_beats),
                               tag: wr[client].req_tag});
            write_bursts++;
          end

          // Beats in request order, bytes under their strobes
          if (wr[client].data_valid && wr[client].data_ready) begin
            if (requests.size() == 0) begin
              $error("write client %0d: data beat without a request", client);
            end else begin
              automatic addr_t address = requests[0].address + addr_t'(16 * beat);
              for (int lane = 0; lane < BeatBytes; lane++) begin
                if (wr[client].strb[lane]) begin
                  memory[address+addr_t'(lane)]  = wr[client].data[lane*8+:8];
                  written[address+addr_t'(lane)] = write_count(address + addr_t'(lane)) + 1;
                end
              end
              beat++;
              if (wr[client].data_last != (beat == requests[0].beats)) begin
                $error("write client %0d: data_last %0b on beat %0d of %0d", client,
                       wr[client].data_last, beat, requests[0].beats);
              end
              if (beat == requests[0].beats) begin
                responses.push_back(
                    '{due: cycle + longint'(random_between(write_latency_min, write_latency_max)),
                    tag: requests[0].tag});
                void'(requests.pop_front());
                beat = 0;
              end
            end
          end
          wr[client].req_ready  <= ($urandom_range(99) < ready_percent);
          wr[client].data_ready <= ($urandom_range(99) < data_percent);

          // Responses in order
          wr[client].done_valid <= 1'b0;
          if (responses.size() != 0 && responses[0].due <= cycle) begin
            wr[client].done_valid <= 1'b1;
            wr[client].done_tag   <= responses[0].tag;
            void'(responses.pop_front());
          end
        end
      end
  end

endmodule
