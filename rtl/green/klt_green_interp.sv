// Green interpolation datapath

module klt_green_interp
  import klt_pkg::*;
#(
    parameter int unsigned META_W = 32
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               en,
    input  green_cfg_t                         cfg,
    input  logic                               in_valid,
    input  logic       [       6:0][PIX_W-1:0] row_cross,
    input  logic       [       6:0][PIX_W-1:0] column_cross,
    input  logic       [META_W-1:0]            in_meta,
    output logic                               out_valid,
    output logic       [ PIX_W-1:0]            out_green,
    output logic       [META_W-1:0]            out_meta,
    output logic       [       2:0]            out_case
);

  localparam int unsigned DIFF_W = PIX_W + 1;
  localparam int unsigned SUM_W = PIX_W + 3;
  localparam int unsigned TOTAL_W = SUM_W + 1;
  localparam int unsigned EST_W = PIX_W + 4;
  localparam int unsigned RATIO_W = GRN_RATIO_W;
  localparam int unsigned PRODUCT_W = SUM_W + RATIO_W;
  localparam int unsigned DIGIT_W = 4;
  localparam int unsigned PARTS = RATIO_W / DIGIT_W;
  localparam int unsigned PART_W = SUM_W + DIGIT_W;
  localparam int unsigned WEIGHT_FRAC = 10;
  localparam int unsigned WEIGHT_W = WEIGHT_FRAC + 1;
  localparam int unsigned BLEND_W = EST_W + WEIGHT_FRAC + 2;
  localparam int unsigned ROUND_SHIFT = WEIGHT_FRAC + 2;
  localparam int unsigned RECIP_IN_W = TOTAL_W;
  localparam int unsigned RECIP_LATENCY = 3;
  localparam int unsigned MANT_W = 10;
  localparam int unsigned SHIFT_W = $clog2(RECIP_IN_W);
  localparam int unsigned NUM_PRODUCT_W = SUM_W + MANT_W;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1 << WEIGHT_FRAC);
  localparam logic [WEIGHT_W-1:0] WEIGHT_HALF = WEIGHT_W'(1 << (WEIGHT_FRAC - 1));
  localparam logic [PIX_W-1:0] PIX_MAX = '1;

  typedef enum logic [2:0] {
    CASE_H_ONE = 3'd1,
    CASE_V_ONE = 3'd2,
    CASE_H_TWO = 3'd3,
    CASE_V_TWO = 3'd4,
    CASE_BLEND = 3'd5
  } case_e;

  function automatic logic [DIFF_W-1:0] second_diff(input logic [PIX_W-1:0] outer_a,
                                                    input logic [PIX_W-1:0] middle,
                                                    input logic [PIX_W-1:0] outer_b);
    logic signed [DIFF_W+1:0] value;
    value = $signed({3'b0, outer_a}) + $signed({3'b0, outer_b}) - $signed({2'b0, middle, 1'b0});
    return (value < 0) ? DIFF_W'(-value) : DIFF_W'(value);
  endfunction

  function automatic logic signed [PIX_W:0] sample_diff(input logic [PIX_W-1:0] minuend,
                                                        input logic [PIX_W-1:0] subtrahend);
    return $signed({1'b0, minuend}) - $signed({1'b0, subtrahend});
  endfunction

  function automatic logic [DIFF_W-1:0] magnitude(input logic signed [DIFF_W:0] value);
    return (value < 0) ? DIFF_W'(-value) : DIFF_W'(value);
  endfunction

  // Take second differences and sums
  logic s1_valid;
  logic [META_W-1:0] s1_meta;
  logic [DIFF_W-1:0] s1_ech, s1_el, s1_er, s1_ecv, s1_eu, s1_ed;
  logic [PIX_W:0] s1_sum_h, s1_sum_v;
  logic signed [PIX_W:0] s1_cl, s1_cr, s1_cu, s1_cd;

  always_ff @(posedge clk) begin
    if (rst) s1_valid <= 1'b0;
    else if (en) s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_meta  <= in_meta;
      s1_ech   <= second_diff(row_cross[1], row_cross[3], row_cross[5]);
      s1_el    <= second_diff(row_cross[0], row_cross[2], row_cross[4]);
      s1_er    <= second_diff(row_cross[6], row_cross[4], row_cross[2]);
      s1_ecv   <= second_diff(column_cross[1], column_cross[3], column_cross[5]);
      s1_eu    <= second_diff(column_cross[0], column_cross[2], column_cross[4]);
      s1_ed    <= second_diff(column_cross[6], column_cross[4], column_cross[2]);
      s1_sum_h <= {1'b0, row_cross[2]} + {1'b0, row_cross[4]};
      s1_sum_v <= {1'b0, column_cross[2]} + {1'b0, column_cross[4]};
      s1_cl    <= sample_diff(row_cross[3], row_cross[1]);
      s1_cr    <= sample_diff(row_cross[3], row_cross[5]);
      s1_cu    <= sample_diff(column_cross[3], column_cross[1]);
      s1_cd    <= sample_diff(column_cross[3], column_cross[5]);
    end
  end

  // Add direction strengths and estimates
  logic s2_valid;
  logic [META_W-1:0] s2_meta;
  logic [SUM_W-1:0] s2_eh, s2_ev;
  logic signed [DIFF_W:0] s2_side_h, s2_side_v;
  logic [DIFF_W:0] s2_den_h, s2_den_v;
  logic [DIFF_W-1:0] s2_er, s2_ed;
  logic signed [EST_W-1:0] s2_ah, s2_av, s2_base_h, s2_base_v, s2_diff_h, s2_diff_v;

  always_ff @(posedge clk) begin
    if (rst) s2_valid <= 1'b0;
    else if (en) s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s2_meta   <= s1_meta;
      s2_eh     <= SUM_W'(s1_ech) + SUM_W'(s1_el) + SUM_W'(s1_er);
      s2_ev     <= SUM_W'(s1_ecv) + SUM_W'(s1_eu) + SUM_W'(s1_ed);
      s2_side_h <= $signed({1'b0, s1_el}) - $signed({1'b0, s1_er});
      s2_side_v <= $signed({1'b0, s1_eu}) - $signed({1'b0, s1_ed});
      s2_den_h  <= {1'b0, s1_el} + {1'b0, s1_er};
      s2_den_v  <= {1'b0, s1_eu} + {1'b0, s1_ed};
      s2_er     <= s1_er;
      s2_ed     <= s1_ed;
      s2_ah     <= $signed({2'b0, s1_sum_h, 1'b0}) + EST_W'(s1_cl) + EST_W'(s1_cr);
      s2_av     <= $signed({2'b0, s1_sum_v, 1'b0}) + EST_W'(s1_cu) + EST_W'(s1_cd);
      s2_base_h <= $signed({2'b0, s1_sum_h, 1'b0}) + EST_W'(s1_cr);
      s2_base_v <= $signed({2'b0, s1_sum_v, 1'b0}) + EST_W'(s1_cd);
      s2_diff_h <= EST_W'(s1_cl) - EST_W'(s1_cr);
      s2_diff_v <= EST_W'(s1_cu) - EST_W'(s1_cd);
    end
  end

  // Form threshold flags and sums
  logic s3_valid;
  logic [META_W-1:0] s3_meta;
  logic [PRODUCT_W-1:0] s3_scaled_eh, s3_scaled_ev;
  logic [TOTAL_W-1:0] s3_total;
  logic s3_eh_small, s3_ev_small, s3_side_h, s3_side_v;
  logic [DIFF_W:0] s3_den_h, s3_den_v;
  logic [SUM_W-1:0] s3_eh;
  logic [DIFF_W-1:0] s3_er, s3_ed;
  logic signed [EST_W-1:0] s3_ah, s3_av, s3_base_h, s3_base_v, s3_diff_h, s3_diff_v;
  logic signed [EST_W-1:0] s3_diff_blend;

  always_ff @(posedge clk) begin
    if (rst) s3_valid <= 1'b0;
    else if (en) s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_meta       <= s2_meta;
      s3_scaled_eh  <= PRODUCT_W'(s2_eh) << GRN_RATIO_FRAC;
      s3_scaled_ev  <= PRODUCT_W'(s2_ev) << GRN_RATIO_FRAC;
      s3_total      <= TOTAL_W'(s2_eh) + TOTAL_W'(s2_ev);
      s3_eh_small   <= GRN_THRESH_W'(s2_eh) < cfg.t2;
      s3_ev_small   <= GRN_THRESH_W'(s2_ev) < cfg.t2;
      s3_side_h     <= GRN_THRESH_W'(magnitude(s2_side_h)) > cfg.de;
      s3_side_v     <= GRN_THRESH_W'(magnitude(s2_side_v)) > cfg.de;
      s3_den_h      <= s2_den_h;
      s3_den_v      <= s2_den_v;
      s3_eh         <= s2_eh;
      s3_er         <= s2_er;
      s3_ed         <= s2_ed;
      s3_ah         <= s2_ah;
      s3_av         <= s2_av;
      s3_base_h     <= s2_base_h;
      s3_base_v     <= s2_base_v;
      s3_diff_h     <= s2_diff_h;
      s3_diff_v     <= s2_diff_v;
      s3_diff_blend <= s2_av - s2_ah;
    end
  end

  // Ratio partial products
  logic [PARTS-1:0][PART_W-1:0] s3_part_eh, s3_part_ev;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int part = 0; part < PARTS; part++) begin
        s3_part_eh[part] <= PART_W'(cfg.ratio[part*DIGIT_W+:DIGIT_W]) * PART_W'(s2_eh);
        s3_part_ev[part] <= PART_W'(cfg.ratio[part*DIGIT_W+:DIGIT_W]) * PART_W'(s2_ev);
      end
    end
  end

  // Add the ratio products and select the case
  logic [PRODUCT_W-1:0] ratio_eh, ratio_ev;
  logic hor, ver, textured;
  case_e pick;
  logic [SUM_W-1:0] pick_num;
  logic [RECIP_IN_W-1:0] pick_den;
  logic signed [EST_W-1:0] pick_base, pick_diff;

  always_comb begin
    ratio_eh = '0;
    ratio_ev = '0;
    for (int part = 0; part < PARTS; part++) begin
      ratio_eh += PRODUCT_W'(s3_part_eh[part]) << (part * DIGIT_W);
      ratio_ev += PRODUCT_W'(s3_part_ev[part]) << (part * DIGIT_W);
    end
  end

  assign textured = GRN_THRESH_W'(s3_total) > cfg.t1;
  assign hor = (s3_scaled_ev > ratio_eh) && textured && s3_eh_small;
  assign ver = (s3_scaled_eh > ratio_ev) && textured && s3_ev_small;

  always_comb begin
    if (hor && s3_side_h) begin
      pick      = CASE_H_ONE;
      pick_num  = SUM_W'(s3_er);
      pick_den  = RECIP_IN_W'(s3_den_h);
      pick_base = s3_base_h;
      pick_diff = s3_diff_h;
    end else if (ver && s3_side_v) begin
      pick      = CASE_V_ONE;
      pick_num  = SUM_W'(s3_ed);
      pick_den  = RECIP_IN_W'(s3_den_v);
      pick_base = s3_base_v;
      pick_diff = s3_diff_v;
    end else if (hor) begin
      pick      = CASE_H_TWO;
      pick_num  = '0;
      pick_den  = '0;
      pick_base = s3_ah;
      pick_diff = '0;
    end else if (ver) begin
      pick      = CASE_V_TWO;
      pick_num  = '0;
      pick_den  = '0;
      pick_base = s3_av;
      pick_diff = '0;
    end else begin
      pick      = CASE_BLEND;
      pick_num  = s3_eh;
      pick_den  = s3_total;
      pick_base = s3_ah;
      pick_diff = s3_diff_blend;
    end
  end

  logic s4_valid;
  logic [META_W-1:0] s4_meta;
  case_e s4_case;
  logic [SUM_W-1:0] s4_num;
  logic [RECIP_IN_W-1:0] s4_den;
  logic signed [EST_W-1:0] s4_base, s4_diff;

  always_ff @(posedge clk) begin
    if (rst) s4_valid <= 1'b0;
    else if (en) s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s4_meta <= s3_meta;
      s4_case <= pick;
      s4_num  <= pick_num;
      s4_den  <= pick_den;
      s4_base <= pick_base;
      s4_diff <= pick_diff;
    end
  end

  // Look up the reciprocal of the denominator
  logic [ MANT_W-1:0] recip_mantissa;
  logic [SHIFT_W-1:0] recip_shift;

  klt_recip #(
      .IN_W(RECIP_IN_W)
  ) u_recip (
      .clk     (clk),
      .en      (en),
      .x       (s4_den),
      .mantissa(recip_mantissa),
      .exponent(recip_shift)
  );

  // Carry the case beside the reciprocal, which takes three enabled cycles
  logic [RECIP_LATENCY-1:0] r_valid;
  logic [RECIP_LATENCY-1:0][META_W-1:0] r_meta;
  case_e [RECIP_LATENCY-1:0] r_case;
  logic [RECIP_LATENCY-1:0][SUM_W-1:0] r_num;
  logic [RECIP_LATENCY-1:0] r_zero;
  logic [RECIP_LATENCY-1:0][EST_W-1:0] r_base, r_diff;

  always_ff @(posedge clk) begin
    if (rst) r_valid <= '0;
    else if (en) r_valid <= {r_valid[RECIP_LATENCY-2:0], s4_valid};
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int stage = RECIP_LATENCY - 1; stage > 0; stage--) begin
        r_meta[stage] <= r_meta[stage-1];
        r_case[stage] <= r_case[stage-1];
        r_num[stage]  <= r_num[stage-1];
        r_zero[stage] <= r_zero[stage-1];
        r_base[stage] <= r_base[stage-1];
        r_diff[stage] <= r_diff[stage-1];
      end
      r_meta[0] <= s4_meta;
      r_case[0] <= s4_case;
      r_num[0]  <= s4_num;
      r_zero[0] <= (s4_den == '0);
      r_base[0] <= s4_base;
      r_diff[0] <= s4_diff;
    end
  end

  // Multiply numerator and reciprocal
  localparam int unsigned LAST = RECIP_LATENCY - 1;
  logic s5_valid;
  logic [META_W-1:0] s5_meta;
  case_e s5_case;
  logic s5_zero;
  logic [NUM_PRODUCT_W-1:0] s5_product;
  logic [SHIFT_W-1:0] s5_shift;
  logic signed [EST_W-1:0] s5_base, s5_diff;

  always_ff @(posedge clk) begin
    if (rst) s5_valid <= 1'b0;
    else if (en) s5_valid <= r_valid[LAST];
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s5_meta    <= r_meta[LAST];
      s5_case    <= r_case[LAST];
      s5_zero    <= r_zero[LAST];
      s5_product <= NUM_PRODUCT_W'(r_num[LAST]) * NUM_PRODUCT_W'(recip_mantissa);
      s5_shift   <= recip_shift;
      s5_base    <= r_base[LAST];
      s5_diff    <= r_diff[LAST];
    end
  end

  // Round and limit the weight. The product is shifted one place short, so
  // rounding is an increment of the kept half bit and no rounding constant
  // is built.
  localparam int unsigned HALVES_W = NUM_PRODUCT_W + 1;
  localparam logic [HALVES_W-1:0] HALVES_LIMIT = HALVES_W'(2 * WEIGHT_ONE);

  logic [HALVES_W-1:0] halves;
  logic [WEIGHT_W-1:0] rounded;
  logic saturated;
  logic [WEIGHT_W-1:0] weight;

  assign halves = {s5_product, 1'b0} >> s5_shift;
  assign saturated = halves > HALVES_LIMIT;
  assign rounded = WEIGHT_W'((halves[WEIGHT_W:0] + 1'b1) >> 1);

  always_comb begin
    if (s5_case == CASE_H_TWO || s5_case == CASE_V_TWO) weight = '0;
    else if (s5_zero) weight = WEIGHT_HALF;
    else if (saturated) weight = WEIGHT_ONE;
    else weight = rounded;
  end

  logic s6_valid;
  logic [META_W-1:0] s6_meta;
  case_e s6_case;
  logic [WEIGHT_W-1:0] s6_weight;
  logic signed [EST_W-1:0] s6_base, s6_diff;

  always_ff @(posedge clk) begin
    if (rst) s6_valid <= 1'b0;
    else if (en) s6_valid <= s5_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s6_meta   <= s5_meta;
      s6_case   <= s5_case;
      s6_weight <= weight;
      s6_base   <= s5_base;
      s6_diff   <= s5_diff;
    end
  end

  // Weight the difference
  logic s7_valid;
  logic [META_W-1:0] s7_meta;
  case_e s7_case;
  logic signed [BLEND_W-1:0] s7_weighted;
  logic signed [EST_W-1:0] s7_base;

  always_ff @(posedge clk) begin
    if (rst) s7_valid <= 1'b0;
    else if (en) s7_valid <= s6_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s7_meta     <= s6_meta;
      s7_case     <= s6_case;
      s7_weighted <= $signed({1'b0, s6_weight}) * s6_diff;
      s7_base     <= s6_base;
    end
  end

  // Blend, round and clamp
  logic signed [BLEND_W-1:0] blend;
  logic signed [BLEND_W-1:0] green;

  assign blend = (BLEND_W'(s7_base) <<< WEIGHT_FRAC) + s7_weighted;
  assign green = (blend + (BLEND_W'(1) <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;

  always_ff @(posedge clk) begin
    if (rst) out_valid <= 1'b0;
    else if (en) out_valid <= s7_valid;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_meta <= s7_meta;
      out_case <= s7_case;
      if (green < 0) out_green <= '0;
      else if (green > BLEND_W'(PIX_MAX)) out_green <= PIX_MAX;
      else out_green <= PIX_W'(green);
    end
  end

endmodule
