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
  localparam int unsigned PRODUCT_W = DELTA_W + HDR_WEIGHT_FRAC + 2;
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (HDR_WEIGHT_FRAC - 1);

  logic signed [DELTA_W-1:0] delta;
  logic [LIN_W-1:0] delta_longer;
  logic [LIN_W-1:0] delta_bound;
  logic delta_clip;

  logic signed [PRODUCT_W-1:0] product;
  logic [LIN_W-1:0] product_longer;
  logic [LIN_W-1:0] product_bound;
  logic product_clip;

  logic signed [PRODUCT_W-1:0] step;
  logic [LIN_W-1:0] sum_next;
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

  // Weight it; the weight arrives one stage after the samples
  always_ff @(posedge clk) begin
    if (en) begin
      product        <= PRODUCT_W'(delta) * $signed({1'b0, weight});
      product_longer <= delta_longer;
      product_bound  <= delta_bound;
      product_clip   <= delta_clip;
    end
  end

  // Round and add to the longer input. The result always lies between the
  // two inputs, so the top bits are dropped without a clamp.
  assign step = (product + HALF) >>> HDR_WEIGHT_FRAC;
  assign sum_next = LIN_W'(step + $signed(PRODUCT_W'(product_longer)));

  always_ff @(posedge clk) begin
    if (en) begin
      sum       <= sum_next;
      sum_bound <= product_bound;
      sum_clip  <= product_clip;
    end
  end

  // Apply the clip bound
  always_ff @(posedge clk) begin
    if (en) begin
      merged <= (sum_clip && sum_bound > sum) ? sum_bound : sum;
    end
  end

endmodule
