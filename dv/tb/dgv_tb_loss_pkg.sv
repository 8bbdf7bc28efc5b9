// =============================================================================
// dgv_tb_loss_pkg.sv  Causes and counts of lost element-cycles
// =============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package dgv_tb_loss_pkg;

  localparam int Engines = 2;
  localparam int Levels = 5;

  typedef enum int {
    LossPeriod,
    LossEdgeColumn,
    LossShortTile,
    LossLowTile,
    LossImports,
    LossSeeds,
    LossExports,
    LossCosts,
    LossNorms,
    LossSelect,
    LossBoundaryQueue,
    LossResponses,
    LossDependency,
    LossTurnaround,
    LossLevel,
    LossPost,
    LossJobStart,
    LossJobEnd,
    LossOther,
    NumLosses
  } loss_e;

  // Written by one dgv_tb_loss per engine, cleared at every job start
  longint lost     [Engines][NumLosses];
  longint lost_at  [Engines][Levels][NumLosses];
  longint useful   [Engines];
  longint window   [Engines];

  function automatic string loss_name(input loss_e cause);
    case (cause)
      LossPeriod:        return "zigzag period beyond 2L + 4";
      LossEdgeColumn:    return "one-column zigzags at tile edges";
      LossShortTile:     return "edge tiles shorter than H(l)";
      LossLowTile:       return "tiles of H(l) = 32 rows or less";
      LossImports:       return "store waits for imports";
      LossSeeds:         return "store waits for seeds";
      LossExports:       return "store waits to capture exports";
      LossCosts:         return "store waits for costs";
      LossNorms:         return "store waits for the norm prefetch";
      LossSelect:        return "command waits for selection";
      LossBoundaryQueue: return "command waits for the boundary unit";
      LossResponses:     return "two tiles wait for write responses";
      LossDependency:    return "scheduler's dependency rule";
      LossTurnaround:    return "tile start, drain and issue";
      LossLevel:         return "level transitions";
      LossPost:          return "post-pass";
      LossJobStart:      return "job start";
      LossJobEnd:        return "job end";
      default:           return "other";
    endcase
  endfunction

  function automatic string pad(input string text, input int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  // Prints the table and returns the residue against the completion record
  function automatic longint print_account(input longint cycles, input longint updates,
                                           input int disp_range);
    longint total = 128 * cycles;
    longint lost_total = total - updates * (2 * disp_range + 4);
    longint counted = 0;
    longint used = 0;
    $display("loss account: %0d element-cycles, %0d lost (%0.2f %%)", total, lost_total,
             100.0 * real'(lost_total) / real'(total));
    $display("  %s %14s %8s", pad("cause", 40), "element-cycles", "share");
    for (int cause = 0; cause < int'(NumLosses); cause++) begin
      longint sum = 0;
      for (int engine = 0; engine < Engines; engine++) sum += lost[engine][cause];
      counted += sum;
      $display("  %s %14d %7.2f %%", pad(loss_name(loss_e'(cause)), 40), sum,
               100.0 * real'(sum) / real'(total));
    end
    for (int engine = 0; engine < Engines; engine++) used += useful[engine];
    for (int level = 0; level < Levels; level++) begin
      string row = "";
      longint level_sum = 0;
      for (int cause = 0; cause < int'(NumLosses); cause++) begin
        longint sum = 0;
        for (int engine = 0; engine < Engines; engine++) sum += lost_at[engine][level][cause];
        level_sum += sum;
        if (sum != 0) row = {row, $sformatf(" %0d:%0.2f", cause, 100.0 * real'(sum) / real'(total))};
      end
      if (level_sum != 0) $display("  level %0d, cause:share in %%:%s", level, row);
    end
    $display("  %s %14d %7.2f %%", pad("useful", 40), used, 100.0 * real'(used) / real'(total));
    for (int engine = 0; engine < Engines; engine++) begin
      if (window[engine] != cycles) begin
        $display("  engine %0d counted %0d cycles, the record %0d", engine, window[engine], cycles);
      end
    end
    $display("  residue %0d", lost_total - counted);
    return lost_total - counted;
  endfunction

endpackage
