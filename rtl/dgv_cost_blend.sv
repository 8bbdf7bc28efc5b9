// =============================================================================
// dgv_cost_blend.sv
// Hamming distance, truncated AD and blended cost
// =============================================================================

// Lane (column j, disparity k of the group) pairs left code j with right code
// 8 + j - k, because the right codes of an item start eight columns left of its
// first column and move eight columns left with every d group.
module dgv_cost_blend
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        flush,
    input  logic                                                        advance,
    input  cost_job_t                                                   job,
    input  cost_item_t                                                  item_in,
    input  logic       [RightCodes-1:0][  CodeBits-1:0]                 right_code,
    input  logic       [RightCodes-1:0][PixelWidth-1:0]                 right_pixel,
    input  logic       [ LeftCodes-1:0][  CodeBits-1:0]                 left_code,
    input  logic       [ LeftCodes-1:0][PixelWidth-1:0]                 left_pixel,
    output cost_item_t                                                  item_out,
    output logic       [ LeftCodes-1:0][ CostLanes-1:0][Cost0Width-1:0] cost,
    output logic                                                        busy
);

  localparam int Stages = 3;
  localparam int Parts = 4;
  localparam int PartBits = 16;
  localparam int PartWidth = 5;
  localparam int CensusProductWidth = WeightWidth + HamWidth;
  localparam int AdProductWidth = WeightWidth + PixelWidth;
  localparam int BlendSumWidth = AdProductWidth + 1;
  localparam int BlendShift = 2;
  localparam int Cost0Max = 255;

  // ---------------------------------------------------------------------------
  // Item pipeline
  // ---------------------------------------------------------------------------
  logic       [Stages-1:0] valid_q;
  cost_item_t              item_q  [Stages];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], item_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q[0] <= item_in;
      for (int stage = 1; stage < Stages; stage++) begin
        item_q[stage] <= item_q[stage-1];
      end
    end
  end

  always_comb begin
    item_out       = item_q[Stages-1];
    item_out.valid = valid_q[Stages-1];
  end

  assign busy = |valid_q;

  logic unused_job;
  assign unused_job = ^{job.width, job.height, job.disp_range, job.census, job.left_base,
                        job.right_base, job.img_stride};

  // ---------------------------------------------------------------------------
  // Difference bits and absolute difference
  // ---------------------------------------------------------------------------
  logic [LeftCodes-1:0][CostLanes-1:0][     Parts-1:0][PartWidth-1:0] part_count;
  logic [LeftCodes-1:0][CostLanes-1:0][PixelWidth-1:0]                ad;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int col = 0; col < LeftCodes; col++) begin
        for (int lane = 0; lane < CostLanes; lane++) begin
          logic [Parts*PartBits-1:0] difference;
          logic [    PixelWidth-1:0] left;
          logic [    PixelWidth-1:0] right;
          logic [    PixelWidth-1:0] absolute;
          difference = (Parts * PartBits)'(left_code[col] ^ right_code[CostLanes+col-lane]);
          for (int part = 0; part < Parts; part++) begin
            part_count[col][lane][part] <=
                PartWidth'($countones(difference[part*PartBits+:PartBits]));
          end
          left     = left_pixel[col];
          right    = right_pixel[CostLanes+col-lane];
          absolute = (left > right) ? left - right : right - left;
          ad[col][lane] <= (absolute < job.ad_thresh) ? absolute : job.ad_thresh;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted terms
  // ---------------------------------------------------------------------------
  logic [LeftCodes-1:0][CostLanes-1:0][CensusProductWidth-1:0] census_term;
  logic [LeftCodes-1:0][CostLanes-1:0][    AdProductWidth-1:0] ad_term;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int col = 0; col < LeftCodes; col++) begin
        for (int lane = 0; lane < CostLanes; lane++) begin
          logic [HamWidth-1:0] ham;
          ham = '0;
          for (int part = 0; part < Parts; part++) begin
            ham = ham + HamWidth'(part_count[col][lane][part]);
          end
          census_term[col][lane] <= CensusProductWidth'(job.w_census) * CensusProductWidth'(ham);
          ad_term[col][lane]     <= AdProductWidth'(job.w_ad) * AdProductWidth'(ad[col][lane]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Blend, saturation and the left edge
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int col = 0; col < LeftCodes; col++) begin
        for (int lane = 0; lane < CostLanes; lane++) begin
          logic [BlendSumWidth-1:0] sum;
          logic [BlendSumWidth-1:0] scaled;
          logic                     outside;
          sum = BlendSumWidth'(census_term[col][lane]) + BlendSumWidth'(ad_term[col][lane]);
          scaled = sum >> BlendShift;
          outside = (XWidth + 1)'(item_q[1].col) + (XWidth + 1)'(col)
                  < (XWidth + 1)'(item_q[1].d_base) + (XWidth + 1)'(lane);
          if (outside || scaled > BlendSumWidth'(Cost0Max)) begin
            cost[col][lane] <= Cost0Width'(Cost0Max);
          end else begin
            cost[col][lane] <= Cost0Width'(scaled);
          end
        end
      end
    end
  end

endmodule
