// =============================================================================
// dgv_hazard_if.sv
// Write ranges in flight and the pending read address
// =============================================================================

interface dgv_hazard_if;
  import dgv_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int WriteSlots = MaxWritesInFlight;
  localparam int PageShift = 12;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int PageWidth = AddrWidth - PageShift;
  localparam int BeatIndexWidth = PageShift - BeatShift;

  // ---------------------------------------------------------------------------
  // Writes held by the write DMA
  // ---------------------------------------------------------------------------
  // An entry is valid from the cycle after the write is chosen for AW until two
  // cycles after its B response is taken. issued is set once its AW valid is
  // raised. A range is a 4 KB page and the first and last 16-byte beat in it.
  logic [    WriteSlots-1:0]                     write_valid;
  logic [    WriteSlots-1:0]                     write_issued;
  logic [    WriteSlots-1:0][     PageWidth-1:0] write_page;
  logic [    WriteSlots-1:0][BeatIndexWidth-1:0] write_first;
  logic [    WriteSlots-1:0][BeatIndexWidth-1:0] write_last;

  // ---------------------------------------------------------------------------
  // Read in the read DMA's AR register
  // ---------------------------------------------------------------------------
  // The write DMA raises no AW valid for a range that overlaps this read, so a
  // read that passed the check before the write was chosen goes out first.
  logic                                          read_valid;
  logic [     PageWidth-1:0]                     read_page;
  logic [BeatIndexWidth-1:0]                     read_first;
  logic [BeatIndexWidth-1:0]                     read_last;

  modport writer(
      output write_valid,
      output write_issued,
      output write_page,
      output write_first,
      output write_last,
      input read_valid,
      input read_page,
      input read_first,
      input read_last
  );

  modport reader(
      input write_valid,
      input write_issued,
      input write_page,
      input write_first,
      input write_last,
      output read_valid,
      output read_page,
      output read_first,
      output read_last
  );

  modport monitor(
      input write_valid,
      input write_issued,
      input write_page,
      input write_first,
      input write_last,
      input read_valid,
      input read_page,
      input read_first,
      input read_last
  );
endinterface
