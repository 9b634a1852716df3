// Five-case colour-difference estimate

module klt_cdiff_estimate
  import klt_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           en,
    input  cdiff_cfg_t                     cfg,
    input  logic                           cfg_load,
    input  logic                           in_valid,
    input  logic       [CD_STRENGTH_W-1:0] strength_a,
    input  logic       [CD_STRENGTH_W-1:0] strength_b,
    input  logic       [   CD_TOTAL_W-1:0] total,
    input  logic       [    CD_HALF_W-1:0] half_a1,
    input  logic       [    CD_HALF_W-1:0] half_a2,
    input  logic       [    CD_HALF_W-1:0] half_b1,
    input  logic       [    CD_HALF_W-1:0] half_b2,
    input  logic       [    CD_DIFF_W-1:0] value_a1,
    input  logic       [    CD_DIFF_W-1:0] value_a2,
    input  logic       [    CD_DIFF_W-1:0] value_b1,
    input  logic       [    CD_DIFF_W-1:0] value_b2,
    input  logic       [       SIDE_W-1:0] in_side,
    output logic                           out_valid,
    output logic       [    CD_DIFF_W-1:0] out_value,
    output logic       [              2:0] out_case,
    output logic       [       SIDE_W-1:0] out_side
);

  localparam int unsigned RATIO_W = $bits(CD_RATIO_RESET);
  localparam int unsigned PRODUCT_W = CD_STRENGTH_W + RATIO_W;
  localparam int unsigned DIGIT_W = 4;
  localparam int unsigned PARTS = RATIO_W / DIGIT_W;
  localparam int unsigned PART_W = CD_STRENGTH_W + DIGIT_W;
  localparam int unsigned SUM_W = CD_DIFF_W + 1;
  localparam int unsigned SIDE_DIFF_W = CD_HALF_W + 1;
  localparam int unsigned BASE_W = CD_DIFF_W + 1;
  localparam int unsigned DELTA_W = CD_DIFF_W + 3;
  localparam int unsigned NUM_W = CD_STRENGTH_W;
  localparam int unsigned DEN_W = CD_STRENGTH_W + 1;
  localparam int unsigned WEIGHT_W = 11;
  localparam int unsigned BLEND_W = BASE_W + 12;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1024);
  localparam logic [WEIGHT_W-1:0] WEIGHT_HALF = WEIGHT_W'(512);

  typedef enum logic [2:0] {
    CASE_ONE_A = 3'd1,
    CASE_ONE_B = 3'd2,
    CASE_TWO_A = 3'd3,
    CASE_TWO_B = 3'd4,
    CASE_BLEND = 3'd5
  } case_e;

  // Register the thresholds next to their multiplies and compares. The
  // committed set reaches this unit through the shadow decoders and a wide
  // fan-out, and it changes only at a grant, long before the first pair.
  // Every instance gets a load condition that no other one shares, so that
  // synthesis cannot merge the copies into one register that drives the
  // ratio multiplies of several estimates.
  cdiff_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (cfg_load) begin
      cfg_q <= cfg;
    end
  end

  // Form sums and threshold tests
  logic                            s1_valid;
  logic        [       SIDE_W-1:0] s1_side;
  logic        [CD_STRENGTH_W-1:0] s1_strength_a;
  logic        [CD_STRENGTH_W-1:0] s1_strength_b;
  logic                            s1_total_ok;
  logic                            s1_low_a;
  logic                            s1_low_b;
  logic signed [  SIDE_DIFF_W-1:0] s1_side_a;
  logic signed [  SIDE_DIFF_W-1:0] s1_side_b;
  logic signed [        SUM_W-1:0] s1_sum_a;
  logic signed [        SUM_W-1:0] s1_sum_b;
  logic signed [        SUM_W-1:0] s1_dif_a;
  logic signed [        SUM_W-1:0] s1_dif_b;
  logic signed [    CD_DIFF_W-1:0] s1_value_a2;
  logic signed [    CD_DIFF_W-1:0] s1_value_b2;
  logic        [    CD_HALF_W-1:0] s1_half_a2;
  logic        [    CD_HALF_W-1:0] s1_half_b2;
  logic        [  SIDE_DIFF_W-1:0] s1_den_a;
  logic        [  SIDE_DIFF_W-1:0] s1_den_b;
  logic        [        DEN_W-1:0] s1_den_ab;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else if (en) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_side       <= in_side;
      s1_strength_a <= strength_a;
      s1_strength_b <= strength_b;
      s1_total_ok   <= 20'(total) > cfg_q.t1;
      s1_low_a      <= 20'(strength_a) < cfg_q.t2;
      s1_low_b      <= 20'(strength_b) < cfg_q.t2;
      s1_side_a     <= $signed({1'b0, half_a1}) - $signed({1'b0, half_a2});
      s1_side_b     <= $signed({1'b0, half_b1}) - $signed({1'b0, half_b2});
      s1_sum_a      <= SUM_W'($signed(value_a1)) + SUM_W'($signed(value_a2));
      s1_sum_b      <= SUM_W'($signed(value_b1)) + SUM_W'($signed(value_b2));
      s1_dif_a      <= SUM_W'($signed(value_a1)) - SUM_W'($signed(value_a2));
      s1_dif_b      <= SUM_W'($signed(value_b1)) - SUM_W'($signed(value_b2));
      s1_value_a2   <= value_a2;
      s1_value_b2   <= value_b2;
      s1_half_a2    <= half_a2;
      s1_half_b2    <= half_b2;
      s1_den_a      <= SIDE_DIFF_W'(half_a1) + SIDE_DIFF_W'(half_a2);
      s1_den_b      <= SIDE_DIFF_W'(half_b1) + SIDE_DIFF_W'(half_b2);
      s1_den_ab     <= DEN_W'(strength_a) + DEN_W'(strength_b);
    end
  end

  // Ratio partial products
  logic [PARTS-1:0][PART_W-1:0] s1_part_a;
  logic [PARTS-1:0][PART_W-1:0] s1_part_b;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int part = 0; part < PARTS; part++) begin
        s1_part_a[part] <= PART_W'(cfg_q.ratio[part*DIGIT_W+:DIGIT_W]) * PART_W'(strength_a);
        s1_part_b[part] <= PART_W'(cfg_q.ratio[part*DIGIT_W+:DIGIT_W]) * PART_W'(strength_b);
      end
    end
  end

  // Test directions and sides
  logic                            s2_valid;
  logic        [       SIDE_W-1:0] s2_side;
  logic                            s2_dir_a;
  logic                            s2_dir_b;
  logic                            s2_one_a;
  logic                            s2_one_b;
  logic signed [        SUM_W-1:0] s2_sum_a;
  logic signed [        SUM_W-1:0] s2_sum_b;
  logic signed [        SUM_W-1:0] s2_dif_a;
  logic signed [        SUM_W-1:0] s2_dif_b;
  logic signed [      DELTA_W-1:0] s2_delta_blend;
  logic signed [    CD_DIFF_W-1:0] s2_value_a2;
  logic signed [    CD_DIFF_W-1:0] s2_value_b2;
  logic        [    CD_HALF_W-1:0] s2_half_a2;
  logic        [    CD_HALF_W-1:0] s2_half_b2;
  logic        [  SIDE_DIFF_W-1:0] s2_den_a;
  logic        [  SIDE_DIFF_W-1:0] s2_den_b;
  logic        [        DEN_W-1:0] s2_den_ab;
  logic        [CD_STRENGTH_W-1:0] s2_strength_b;
  logic        [    PRODUCT_W-1:0] product_a;
  logic        [    PRODUCT_W-1:0] product_b;
  logic        [  SIDE_DIFF_W-1:0] side_a_abs;
  logic        [  SIDE_DIFF_W-1:0] side_b_abs;

  always_comb begin
    product_a = '0;
    product_b = '0;
    for (int part = 0; part < PARTS; part++) begin
      product_a += PRODUCT_W'(s1_part_a[part]) << (part * DIGIT_W);
      product_b += PRODUCT_W'(s1_part_b[part]) << (part * DIGIT_W);
    end
  end

  assign side_a_abs = s1_side_a[SIDE_DIFF_W-1] ? SIDE_DIFF_W'(-s1_side_a) : SIDE_DIFF_W'(s1_side_a);
  assign side_b_abs = s1_side_b[SIDE_DIFF_W-1] ? SIDE_DIFF_W'(-s1_side_b) : SIDE_DIFF_W'(s1_side_b);

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else if (en) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s2_side <= s1_side;
      s2_dir_a <= (PRODUCT_W'({s1_strength_b, 8'b0}) > product_a) && s1_total_ok && s1_low_a;
      s2_dir_b <= (PRODUCT_W'({s1_strength_a, 8'b0}) > product_b) && s1_total_ok && s1_low_b;
      s2_one_a <= 20'(side_a_abs) > cfg_q.de;
      s2_one_b <= 20'(side_b_abs) > cfg_q.de;
      s2_sum_a <= s1_sum_a;
      s2_sum_b <= s1_sum_b;
      s2_dif_a <= s1_dif_a;
      s2_dif_b <= s1_dif_b;
      s2_delta_blend <= DELTA_W'(s1_sum_a) - DELTA_W'(s1_sum_b);
      s2_value_a2 <= s1_value_a2;
      s2_value_b2 <= s1_value_b2;
      s2_half_a2 <= s1_half_a2;
      s2_half_b2 <= s1_half_b2;
      s2_den_a <= s1_den_a;
      s2_den_b <= s1_den_b;
      s2_den_ab <= s1_den_ab;
      s2_strength_b <= s1_strength_b;
    end
  end

  // Pick the case and its blend terms
  case_e                     pick_case;
  logic        [  NUM_W-1:0] pick_num;
  logic        [  DEN_W-1:0] pick_den;
  logic signed [ BASE_W-1:0] pick_base;
  logic signed [DELTA_W-1:0] pick_delta;

  always_comb begin
    if (s2_dir_a && s2_one_a) begin
      pick_case  = CASE_ONE_A;
      pick_num   = NUM_W'(s2_half_a2);
      pick_den   = DEN_W'(s2_den_a);
      pick_base  = BASE_W'({s2_value_a2, 1'b0});
      pick_delta = DELTA_W'(s2_dif_a) <<< 1;
    end else if (s2_dir_b && s2_one_b) begin
      pick_case  = CASE_ONE_B;
      pick_num   = NUM_W'(s2_half_b2);
      pick_den   = DEN_W'(s2_den_b);
      pick_base  = BASE_W'({s2_value_b2, 1'b0});
      pick_delta = DELTA_W'(s2_dif_b) <<< 1;
    end else if (s2_dir_a) begin
      pick_case  = CASE_TWO_A;
      pick_num   = '0;
      pick_den   = '0;
      pick_base  = BASE_W'(s2_sum_a);
      pick_delta = '0;
    end else if (s2_dir_b) begin
      pick_case  = CASE_TWO_B;
      pick_num   = '0;
      pick_den   = '0;
      pick_base  = BASE_W'(s2_sum_b);
      pick_delta = '0;
    end else begin
      pick_case  = CASE_BLEND;
      pick_num   = NUM_W'(s2_strength_b);
      pick_den   = s2_den_ab;
      pick_base  = BASE_W'(s2_sum_b);
      pick_delta = s2_delta_blend;
    end
  end

  logic                      s3_valid;
  logic        [ SIDE_W-1:0] s3_side;
  case_e                     s3_case;
  logic        [  NUM_W-1:0] s3_num;
  logic        [  DEN_W-1:0] s3_den;
  logic signed [ BASE_W-1:0] s3_base;
  logic signed [DELTA_W-1:0] s3_delta;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else if (en) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_side  <= s2_side;
      s3_case  <= pick_case;
      s3_num   <= pick_num;
      s3_den   <= pick_den;
      s3_base  <= pick_base;
      s3_delta <= pick_delta;
    end
  end

  // Look up the reciprocal
  localparam int unsigned RECIP_LATENCY = 3;
  localparam int unsigned RECIP_MANT_W = 10;
  localparam int unsigned RECIP_SHIFT_W = $clog2(DEN_W);
  localparam int unsigned CARRY_W = SIDE_W + 3 + NUM_W + 1 + BASE_W + DELTA_W;

  logic [ RECIP_MANT_W-1:0] recip_mantissa;
  logic [RECIP_SHIFT_W-1:0] recip_shift;

  klt_recip #(
      .IN_W(DEN_W)
  ) u_recip (
      .clk     (clk),
      .en      (en),
      .x       (s3_den),
      .mantissa(recip_mantissa),
      .exponent(recip_shift)
  );

  logic [RECIP_LATENCY:0] carry_valid;
  logic [RECIP_LATENCY:0][CARRY_W-1:0] carry;

  assign carry_valid[0] = s3_valid;
  assign carry[0] = {s3_side, s3_case, s3_num, s3_den == '0, s3_base, s3_delta};

  for (genvar stage = 0; stage < RECIP_LATENCY; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (rst) begin
        carry_valid[stage+1] <= 1'b0;
      end else if (en) begin
        carry_valid[stage+1] <= carry_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        carry[stage+1] <= carry[stage];
      end
    end
  end

  logic        [ SIDE_W-1:0] r_side;
  case_e                     r_case;
  logic        [  NUM_W-1:0] r_num;
  logic                      r_den_zero;
  logic signed [ BASE_W-1:0] r_base;
  logic signed [DELTA_W-1:0] r_delta;

  assign {r_side, r_case, r_num, r_den_zero, r_base, r_delta} = carry[RECIP_LATENCY];

  // Scale the numerator by the reciprocal
  localparam int unsigned QUOTIENT_W = NUM_W + RECIP_MANT_W;

  logic                            s4_valid;
  logic        [       SIDE_W-1:0] s4_side;
  case_e                           s4_case;
  logic        [   QUOTIENT_W-1:0] s4_quotient;
  logic        [RECIP_SHIFT_W-1:0] s4_shift;
  logic                            s4_den_zero;
  logic signed [       BASE_W-1:0] s4_base;
  logic signed [      DELTA_W-1:0] s4_delta;

  always_ff @(posedge clk) begin
    if (rst) begin
      s4_valid <= 1'b0;
    end else if (en) begin
      s4_valid <= carry_valid[RECIP_LATENCY];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s4_side     <= r_side;
      s4_case     <= r_case;
      s4_quotient <= QUOTIENT_W'(r_num) * QUOTIENT_W'(recip_mantissa);
      s4_shift    <= recip_shift;
      s4_den_zero <= r_den_zero;
      s4_base     <= r_base;
      s4_delta    <= r_delta;
    end
  end

  // Round the weight. The quotient is shifted one place short, so rounding
  // is an increment of the kept half bit and no rounding constant is built.
  localparam int unsigned HALVES_W = QUOTIENT_W + 1;
  localparam logic [HALVES_W-1:0] HALVES_LIMIT = HALVES_W'(2 * WEIGHT_ONE);

  logic [HALVES_W-1:0] halves;
  logic [WEIGHT_W-1:0] rounded;
  logic                saturated;
  logic [WEIGHT_W-1:0] weight;

  assign halves = {s4_quotient, 1'b0} >> s4_shift;
  assign saturated = halves > HALVES_LIMIT;
  assign rounded = WEIGHT_W'((halves[WEIGHT_W:0] + 1'b1) >> 1);

  always_comb begin
    if (s4_case == CASE_TWO_A || s4_case == CASE_TWO_B) begin
      weight = '0;
    end else if (s4_den_zero) begin
      weight = WEIGHT_HALF;
    end else if (saturated) begin
      weight = WEIGHT_ONE;
    end else begin
      weight = rounded;
    end
  end

  logic                       s5_valid;
  logic        [  SIDE_W-1:0] s5_side;
  case_e                      s5_case;
  logic        [WEIGHT_W-1:0] s5_weight;
  logic signed [  BASE_W-1:0] s5_base;
  logic signed [ DELTA_W-1:0] s5_delta;

  always_ff @(posedge clk) begin
    if (rst) begin
      s5_valid <= 1'b0;
    end else if (en) begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s5_side   <= s4_side;
      s5_case   <= s4_case;
      s5_weight <= weight;
      s5_base   <= s4_base;
      s5_delta  <= s4_delta;
    end
  end

  // Weight the difference
  logic                      s6_valid;
  logic        [ SIDE_W-1:0] s6_side;
  case_e                     s6_case;
  logic signed [BLEND_W-1:0] s6_product;
  logic signed [ BASE_W-1:0] s6_base;

  always_ff @(posedge clk) begin
    if (rst) begin
      s6_valid <= 1'b0;
    end else if (en) begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s6_side    <= s5_side;
      s6_case    <= s5_case;
      s6_product <= BLEND_W'($signed({1'b0, s5_weight}) * s5_delta);
      s6_base    <= s5_base;
    end
  end

  // Blend and round
  logic signed [BLEND_W-1:0] blend;

  assign blend = (BLEND_W'(s6_base) <<< 10) + s6_product + BLEND_W'(1024);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_side  <= s6_side;
      out_case  <= s6_case;
      out_value <= CD_DIFF_W'(blend >>> 11);
    end
  end

endmodule
