// Noise filter blend of one sample

module klt_tnr_blend
  import klt_pkg::*;
(
    input  logic                      clk,
    input  logic                      en,
    input  logic        [TNR_K_W-1:0] k,
    input  logic        [  YUV_W-1:0] prior,
    input  logic signed [    YUV_W:0] diff,
    output logic        [  YUV_W-1:0] out
);

  localparam int unsigned PRODUCT_W = TNR_K_W + YUV_W + 1;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned TOTAL_W = PRODUCT_W + 1;
  localparam int HALF = 1 << (SCALE_W - 1);

  logic signed [  PRODUCT_W-1:0] product;
  logic        [      YUV_W-1:0] prior_held;
  logic signed [YUV_W+SCALE_W:0] scaled_prior;
  logic signed [    TOTAL_W-1:0] total;

  // Scale the difference
  always_ff @(posedge clk) begin
    if (en) begin
      product    <= $signed({1'b0, k}) * diff;
      prior_held <= prior;
    end
  end

  // Add the reference sample in units of 1/256 and round half up. The sum is
  // never negative and never above 1023.5, so its integer part needs no clip.
  assign scaled_prior = $signed({1'b0, prior_held, SCALE_W'(0)});
  assign total = TOTAL_W'(scaled_prior) + TOTAL_W'(product) + TOTAL_W'(HALF);

  always_ff @(posedge clk) begin
    if (en) begin
      out <= total[SCALE_W+:YUV_W];
    end
  end

  logic unused_total;
  assign unused_total = ^{total[TOTAL_W-1:SCALE_W+YUV_W], total[SCALE_W-1:0]};

endmodule
