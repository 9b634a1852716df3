// HDR blend step

module klt_hdr_blend
  import klt_pkg::*;
(
    input  logic                     clk,
    input  logic                     en,
    input  logic [        LIN_W-1:0] longer,
    input  logic [        LIN_W-1:0] shorter,
    input  logic [        LIN_W-1:0] bound,
    input  logic                     clip,
    input  logic [HDR_WEIGHT_FRAC:0] weight,
    output logic [        LIN_W-1:0] merged
);

  localparam int unsigned DELTA_W = LIN_W + 1;
  localparam int unsigned DELTA_LOW_W = 10;
  localparam int unsigned DELTA_HIGH_W = DELTA_W - DELTA_LOW_W;
  localparam int unsigned LOW_W = 7;
  localparam int unsigned HIGH_W = HDR_WEIGHT_FRAC + 1 - LOW_W;
  localparam int unsigned LOW_LOW_W = DELTA_LOW_W + LOW_W;
  localparam int unsigned LOW_HIGH_W = DELTA_LOW_W + HIGH_W;
  localparam int unsigned HIGH_LOW_W = DELTA_HIGH_W + LOW_W;
  localparam int unsigned HIGH_HIGH_W = DELTA_HIGH_W + HIGH_W;
  localparam int unsigned SUM_W = LIN_W + HDR_WEIGHT_FRAC;
  localparam logic [HDR_WEIGHT_FRAC-1:0] HALF = 1 << (HDR_WEIGHT_FRAC - 1);

  logic signed [DELTA_W-1:0] delta;
  logic [LIN_W-1:0] delta_longer;
  logic [LIN_W-1:0] delta_bound;
  logic delta_clip;

  logic [LOW_LOW_W-1:0] part_low_low;
  logic [LOW_HIGH_W-1:0] part_low_high;
  logic signed [HIGH_LOW_W-1:0] part_high_low;
  logic signed [HIGH_HIGH_W-1:0] part_high_high;
  logic [LIN_W-1:0] part_longer;
  logic [LIN_W-1:0] part_bound;
  logic part_clip;

  logic [SUM_W-1:0] total;
  logic [LIN_W-1:0] sum;
  logic [LIN_W-1:0] sum_bound;
  logic sum_clip;

  // Take the difference
  always_ff @(posedge clk) begin
    if (en) begin
      delta        <= $signed({1'b0, shorter}) - $signed({1'b0, longer});
      delta_longer <= longer;
      delta_bound  <= bound;
      delta_clip   <= clip;
    end
  end

  // Weight it in four parts. Note that the weight arrives one stage after
  // the samples.
  always_ff @(posedge clk) begin
    logic [DELTA_LOW_W-1:0] delta_low;
    logic signed [DELTA_HIGH_W-1:0] delta_high;
    if (en) begin
      delta_low  = delta[DELTA_LOW_W-1:0];
      delta_high = delta[DELTA_W-1:DELTA_LOW_W];
      part_low_low <= LOW_LOW_W'(delta_low) * LOW_LOW_W'(weight[LOW_W-1:0]);
      part_low_high <= LOW_HIGH_W'(delta_low) * LOW_HIGH_W'(weight[HDR_WEIGHT_FRAC:LOW_W]);
      part_high_low <= delta_high * $signed({1'b0, weight[LOW_W-1:0]});
      part_high_high <= delta_high * $signed({1'b0, weight[HDR_WEIGHT_FRAC:LOW_W]});
      part_longer <= delta_longer;
      part_bound <= delta_bound;
      part_clip <= delta_clip;
    end
  end

  // Add the four parts, the rounding half and the longer input in one sum.
  // With the longer input placed above the fraction bits, the upper bits of
  // the sum are the rounded and shifted product plus the longer input. That
  // result always lies between the two inputs, and the bits above it are
  // dropped without a clamp.
  assign total = {part_longer, HALF} + SUM_W'(part_low_low) + (SUM_W'(part_low_high) << LOW_W)
      + (SUM_W'(part_high_low) << DELTA_LOW_W) + (SUM_W'(part_high_high) << (DELTA_LOW_W + LOW_W));

  always_ff @(posedge clk) begin
    if (en) begin
      sum       <= LIN_W'(total >> HDR_WEIGHT_FRAC);
      sum_bound <= part_bound;
      sum_clip  <= part_clip;
    end
  end

  // Apply the clip bound
  always_ff @(posedge clk) begin
    if (en) begin
      merged <= (sum_clip && sum_bound > sum) ? sum_bound : sum;
    end
  end

endmodule
