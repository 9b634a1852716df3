// Piecewise-linear curve with 16 knees

module klt_pwl #(
    parameter int unsigned IN_W       = 12,
    parameter int unsigned OUT_W      = 20,
    parameter int unsigned SLOPE_W    = 16,
    parameter int unsigned SLOPE_FRAC = 8
) (
    input  logic                                       clk,
    input  logic                                       en,
    input  logic [              IN_W-1:0]              x,
    input  logic [klt_pkg::PWL_KNEES-1:0][   IN_W-1:0] knee_x,
    input  logic [klt_pkg::PWL_KNEES-1:0][  OUT_W-1:0] knee_y,
    input  logic [klt_pkg::PWL_KNEES-1:0][SLOPE_W-1:0] slope,
    output logic [             OUT_W-1:0]              y
);

  localparam int unsigned KNEES = klt_pkg::PWL_KNEES;
  localparam int unsigned KNEE_W = $clog2(KNEES);
  localparam int unsigned LOW_W = (IN_W > 16) ? 16 : IN_W;
  localparam int unsigned HIGH_W = (IN_W > 16) ? IN_W - 16 : 1;
  localparam int unsigned PRODUCT_W = IN_W + SLOPE_W;
  localparam int unsigned SHIFTED_W = PRODUCT_W - SLOPE_FRAC;
  localparam int unsigned SUM_W = ((SHIFTED_W > OUT_W) ? SHIFTED_W : OUT_W) + 1;
  localparam logic [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) << (SLOPE_FRAC - 1);
  localparam logic [SUM_W-1:0] LIMIT = SUM_W'({OUT_W{1'b1}});

  // Stage 1
  logic [KNEES-1:0] s1_above;
  logic [IN_W-1:0] s1_x;

  // Stage 2
  logic [KNEE_W-1:0] segment;
  logic [KNEES-1:0] higher;
  logic [KNEES-1:0][IN_W-1:0] offset;
  logic [IN_W-1:0] delta;
  logic [IN_W-1:0] s2_delta;
  logic [SLOPE_W-1:0] s2_slope;
  logic [OUT_W-1:0] s2_base;

  // Stage 3
  logic [LOW_W+SLOPE_W-1:0] s3_low;
  logic [HIGH_W+SLOPE_W-1:0] s3_high;
  logic [OUT_W-1:0] s3_base;

  // Stage 4
  logic [PRODUCT_W-1:0] s4_product;
  logic [OUT_W-1:0] s4_base;

  logic [SUM_W-1:0] sum;

  // Compare against every knee
  always_ff @(posedge clk) begin
    if (en) begin
      for (int unsigned knee = 0; knee < KNEES; knee++) begin
        s1_above[knee] <= (x >= knee_x[knee]);
      end
      s1_x <= x;
    end
  end

  // Pick the highest knee at or below x
  always_comb begin
    segment = '0;
    for (int unsigned knee = 1; knee < KNEES; knee++) begin
      if (s1_above[knee]) segment = KNEE_W'(knee);
    end
  end

  // Subtract every knee beside the pick, so that no carry chain waits for
  // the segment. Below the first knee the offset is zero, so y is knee_y[0].
  always_comb begin
    higher = '0;
    for (int unsigned step = 1; step < KNEES; step++) begin
      higher[KNEES-1-step] = higher[KNEES-step] || s1_above[KNEES-step];
    end
    delta = '0;
    for (int unsigned knee = 0; knee < KNEES; knee++) begin
      offset[knee] = s1_x - knee_x[knee];
      if (s1_above[knee] && !higher[knee]) delta |= offset[knee];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s2_delta <= delta;
      s2_slope <= slope[segment];
      s2_base  <= knee_y[segment];
    end
  end

  // Multiply in 16-bit halves
  if (IN_W > 16) begin : g_split
    always_ff @(posedge clk) begin
      if (en) begin
        s3_low  <= s2_delta[15:0] * s2_slope;
        s3_high <= s2_delta[IN_W-1:16] * s2_slope;
      end
    end
  end else begin : g_single
    assign s3_high = '0;
    always_ff @(posedge clk) begin
      if (en) begin
        s3_low <= s2_delta * s2_slope;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_base <= s2_base;
    end
  end

  // Join the halves and round
  always_ff @(posedge clk) begin
    if (en) begin
      s4_product <= (PRODUCT_W'(s3_high) << 16) + PRODUCT_W'(s3_low) + ROUND;
      s4_base    <= s3_base;
    end
  end

  // Add the knee value and saturate
  assign sum = SUM_W'(s4_base) + SUM_W'(s4_product >> SLOPE_FRAC);

  always_ff @(posedge clk) begin
    if (en) begin
      y <= (sum > LIMIT) ? OUT_W'(LIMIT) : OUT_W'(sum);
    end
  end

endmodule
