// Tone quad gain from the four nearest nodes

module klt_tone_weight
  import klt_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    en,
    input  logic        [TONE_RANGE_ENTRIES-1:0][              7:0] range,
    input  logic        [   TONE_STRENGTH_W-1:0]                    strength,
    input  logic        [        TONE_LOG_W-1:0]                    level,
    input  tone_node_t  [                   3:0]                    node,
    input  logic        [                   3:0][TONE_WEIGHT_W-1:0] spatial,
    output logic signed [       TONE_GAIN_W-1:0]                    log_gain
);

  localparam int unsigned NODES = 4;
  localparam int unsigned DIFF_W = TONE_LOG_W + 1;
  localparam int unsigned RANGE_W = 12;
  localparam int unsigned NUM_W = TONE_WEIGHT_W + TONE_GAIN_W + 2;
  localparam int unsigned DEN_W = TONE_WEIGHT_W + 2;
  localparam int unsigned RECIP_LATENCY = 3;
  localparam int unsigned SHIFT_W = $clog2(DEN_W);
  localparam int unsigned NORMAL_W = 16;
  localparam int unsigned MANTISSA_W = 10;
  localparam int unsigned CORRECTION_W = 27;
  localparam int unsigned CORRECTION_SPLIT = 14;
  localparam int unsigned ESTIMATE_W = MANTISSA_W + CORRECTION_W;
  localparam int unsigned SCALED_W = NUM_W + NORMAL_W + 1;
  localparam int unsigned HALF_W = NORMAL_W / 2;
  localparam int unsigned LIMITED_W = TONE_GAIN_W;
  localparam int unsigned STRENGTHENED_W = LIMITED_W + TONE_STRENGTH_W;
  localparam int unsigned NUM_DELAY = 7;
  localparam logic [TONE_STRENGTH_W-1:0] FULL_STRENGTH = TONE_STRENGTH_W'(256);

  typedef logic [TONE_WEIGHT_W-1:0] weight_t;
  typedef logic signed [TONE_GAIN_W-1:0] gain_t;

  // Distance in log luma
  logic signed [DIFF_W-1:0] s1_diff[NODES];
  weight_t [NODES-1:0] s1_spatial;
  gain_t s1_gain[NODES];
  logic [NODES-1:0][DIFF_W-1:0] s2_distance;
  weight_t [NODES-1:0] s2_spatial;
  gain_t s2_gain[NODES];

  // Range weight
  logic [NODES-1:0] s3_far;
  logic [NODES-1:0][7:0] s3_base;
  logic signed [8:0] s3_slope[NODES];
  logic [NODES-1:0][11:0] s3_position;
  weight_t [NODES-1:0] s3_spatial;
  gain_t s3_gain[NODES];
  logic signed [21:0] s4_step[NODES];
  logic [NODES-1:0] s4_far;
  logic [NODES-1:0][7:0] s4_base;
  weight_t [NODES-1:0] s4_spatial;
  gain_t s4_gain[NODES];
  logic [NODES-1:0][RANGE_W-1:0] s5_range;
  weight_t [NODES-1:0] s5_spatial;
  gain_t s5_gain[NODES];

  // Weights and sums
  weight_t [NODES-1:0] s6_weight;
  gain_t s6_gain[NODES];
  logic [NODES-1:0][TONE_WEIGHT_W+HALF_W-1:0] s7_low;
  logic signed [TONE_WEIGHT_W+HALF_W:0] s7_high[NODES];
  logic [1:0][DEN_W-2:0] s7_den_pair;
  logic signed [NUM_W-2:0] s8_num_pair[2];
  logic [DEN_W-1:0] s8_den;
  logic signed [NUM_W-1:0] s9_num;

  // Reciprocal with one Newton-Raphson step
  logic [MANTISSA_W-1:0] recip_mantissa;
  logic [SHIFT_W-1:0] recip_shift;
  logic [RECIP_LATENCY-1:0][DEN_W-1:0] den_delay;
  logic signed [NUM_W-1:0] num_delay[NUM_DELAY];
  logic [NORMAL_W-1:0] r1_normal;
  logic [MANTISSA_W-1:0] r1_mantissa;
  logic [SHIFT_W-1:0] r1_shift;
  logic [NORMAL_W+MANTISSA_W-1:0] r2_product;
  logic [MANTISSA_W-1:0] r2_mantissa;
  logic [SHIFT_W-1:0] r2_shift;
  logic [CORRECTION_W-1:0] r3_correction;
  logic [MANTISSA_W-1:0] r3_mantissa;
  logic [SHIFT_W-1:0] r3_shift;
  logic [MANTISSA_W+CORRECTION_SPLIT-1:0] r4_low;
  logic [ESTIMATE_W-CORRECTION_SPLIT-1:0] r4_high;
  logic [SHIFT_W-1:0] r4_shift;
  logic [ESTIMATE_W-1:0] rounded_estimate;
  logic [NORMAL_W-1:0] r5_inverse;
  logic [SHIFT_W-1:0] r5_shift;

  // Quotient
  logic [1:0][NORMAL_W+HALF_W-1:0] r6_low;
  logic [1:0][NORMAL_W+HALF_W-1:0] r6_middle;
  logic signed [NORMAL_W+2:0] r6_top;
  logic [SHIFT_W-1:0] r6_shift;
  logic signed [SCALED_W-1:0] r7_lower;
  logic signed [SCALED_W-1:0] r7_upper;
  logic [SHIFT_W-1:0] r7_shift;
  logic signed [SCALED_W-1:0] r8_scaled;
  logic [SHIFT_W-1:0] r8_shift;
  logic signed [SCALED_W-1:0] r9_quotient;
  gain_t r10_limited;
  logic [TONE_STRENGTH_W-1:0] strength_limited;
  logic signed [STRENGTHENED_W-1:0] r11_strengthened;

  // Take the distance of each node
  always_ff @(posedge clk) begin
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        s1_diff[index] <= $signed({1'b0, level}) - $signed({1'b0, node[index].level});
        s1_spatial[index] <= spatial[index];
        s1_gain[index] <= node[index].gain;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        s2_distance[index] <= (s1_diff[index] < 0) ? DIFF_W'(-s1_diff[index]) : DIFF_W'(s1_diff[index]);
        s2_spatial[index] <= s1_spatial[index];
        s2_gain[index] <= s1_gain[index];
      end
    end
  end

  // Read the range table at the quarter stop below
  always_ff @(posedge clk) begin
    logic [3:0] entry;
    logic [7:0] next;
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        entry = s2_distance[index][15:12];
        next  = (entry == 4'd15) ? range[16] : range[entry+1'b1];
        s3_far[index] <= (s2_distance[index][DIFF_W-1:16] != '0);
        s3_base[index] <= range[entry];
        s3_slope[index] <= $signed({1'b0, next}) - $signed({1'b0, range[entry]});
        s3_position[index] <= s2_distance[index][11:0];
        s3_spatial[index] <= s2_spatial[index];
        s3_gain[index] <= s2_gain[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        s4_step[index] <= s3_slope[index] * $signed({1'b0, s3_position[index]});
        s4_far[index] <= s3_far[index];
        s4_base[index] <= s3_base[index];
        s4_spatial[index] <= s3_spatial[index];
        s4_gain[index] <= s3_gain[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    logic signed [21:0] interpolated;
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        interpolated = $signed({2'b0, s4_base[index], 12'b0}) + s4_step[index];
        s5_range[index] <= s4_far[index] ? {range[16], 4'b0} : RANGE_W'(interpolated >>> 8);
        s5_spatial[index] <= s4_spatial[index];
        s5_gain[index] <= s4_gain[index];
      end
    end
  end

  // Combine spatial and range weights
  always_ff @(posedge clk) begin
    logic [TONE_WEIGHT_W+RANGE_W-1:0] product;
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        product = s5_spatial[index] * s5_range[index];
        s6_weight[index] <= weight_t'(product >> 12);
        s6_gain[index]   <= s5_gain[index];
      end
    end
  end

  // Weigh each byte of the node gains, then sum in pairs
  always_ff @(posedge clk) begin
    logic signed [HALF_W-1:0] gain_high;
    if (en) begin
      for (int index = 0; index < NODES; index++) begin
        gain_high = s6_gain[index][TONE_GAIN_W-1:HALF_W];
        s7_low[index]  <= s6_weight[index] * s6_gain[index][HALF_W-1:0];
        s7_high[index] <= $signed({1'b0, s6_weight[index]}) * gain_high;
      end
      s7_den_pair[0] <= (DEN_W - 1)'(s6_weight[0]) + (DEN_W - 1)'(s6_weight[1]);
      s7_den_pair[1] <= (DEN_W - 1)'(s6_weight[2]) + (DEN_W - 1)'(s6_weight[3]);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int pair = 0; pair < 2; pair++) begin
        s8_num_pair[pair] <= (NUM_W - 1)'(s7_low[2*pair]) + (NUM_W - 1)'(s7_low[2*pair+1])
            + ((NUM_W - 1)'(s7_high[2*pair]) <<< HALF_W) + ((NUM_W - 1)'(s7_high[2*pair+1]) <<< HALF_W);
      end
      s8_den <= DEN_W'(s7_den_pair[0]) + DEN_W'(s7_den_pair[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s9_num <= NUM_W'(s8_num_pair[0]) + NUM_W'(s8_num_pair[1]);
    end
  end

  // Estimate the reciprocal of den
  klt_recip #(
      .IN_W(DEN_W)
  ) u_recip (
      .clk     (clk),
      .en      (en),
      .x       (s8_den),
      .mantissa(recip_mantissa),
      .exponent(recip_shift)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      den_delay <= {den_delay[RECIP_LATENCY-2:0], s8_den};
      num_delay[0] <= s9_num;
      for (int stage = 1; stage < NUM_DELAY; stage++) begin
        num_delay[stage] <= num_delay[stage-1];
      end
    end
  end

  // Normalize den to 16 bits beside its reciprocal. Shifting left by 15
  // first gives both directions of the shift from one right shift.
  always_ff @(posedge clk) begin
    if (en) begin
      r1_normal <= NORMAL_W'({den_delay[RECIP_LATENCY-1], 15'b0} >> recip_shift);
      r1_mantissa <= recip_mantissa;
      r1_shift <= recip_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      r2_product  <= r1_normal * r1_mantissa;
      r2_mantissa <= r1_mantissa;
      r2_shift    <= r1_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      r3_correction <= CORRECTION_W'(1 << 26) - CORRECTION_W'(r2_product);
      r3_mantissa   <= r2_mantissa;
      r3_shift      <= r2_shift;
    end
  end

  // Refine in two partial products, which the next stage adds with the
  // rounding term
  always_ff @(posedge clk) begin
    if (en) begin
      r4_low   <= r3_mantissa * r3_correction[CORRECTION_SPLIT-1:0];
      r4_high  <= r3_mantissa * r3_correction[CORRECTION_W-1:CORRECTION_SPLIT];
      r4_shift <= r3_shift;
    end
  end

  assign rounded_estimate = (ESTIMATE_W'(r4_low) + (ESTIMATE_W'(r4_high) << CORRECTION_SPLIT)
      + ESTIMATE_W'(1 << 18)) >> 19;

  always_ff @(posedge clk) begin
    if (en) begin
      r5_inverse <= (rounded_estimate > ESTIMATE_W'(65535)) ? '1 : NORMAL_W'(rounded_estimate);
      r5_shift   <= r4_shift;
    end
  end

  // Multiply num by the inverse
  always_ff @(posedge clk) begin
    logic signed [NUM_W-1:0] num;
    num = num_delay[NUM_DELAY-1];
    if (en) begin
      for (int half = 0; half < 2; half++) begin
        r6_low[half]    <= num[15:0] * r5_inverse[half*HALF_W+:HALF_W];
        r6_middle[half] <= num[31:16] * r5_inverse[half*HALF_W+:HALF_W];
      end
      r6_top   <= $signed(num[NUM_W-1:32]) * $signed({1'b0, r5_inverse});
      r6_shift <= r5_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      r7_lower <= SCALED_W'(r6_low[0]) + (SCALED_W'(r6_low[1]) << HALF_W)
          + (SCALED_W'(r6_middle[0]) << 16);
      r7_upper <= (SCALED_W'(r6_middle[1]) << (16 + HALF_W)) + (SCALED_W'(r6_top) << 32)
          + (SCALED_W'(1) << (r6_shift + 15));
      r7_shift <= r6_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      r8_scaled <= r7_lower + r7_upper;
      r8_shift  <= r7_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      r9_quotient <= r8_scaled >>> (r8_shift + 16);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      if (r9_quotient > $signed(SCALED_W'(TONE_GAIN_LIMIT))) begin
        r10_limited <= gain_t'(TONE_GAIN_LIMIT);
      end else if (r9_quotient < -$signed(SCALED_W'(TONE_GAIN_LIMIT))) begin
        r10_limited <= -gain_t'(TONE_GAIN_LIMIT);
      end else begin
        r10_limited <= gain_t'(r9_quotient);
      end
    end
  end

  // Scale by the strength
  always_ff @(posedge clk) begin
    strength_limited <= (strength > FULL_STRENGTH) ? FULL_STRENGTH : strength;
  end

  always_ff @(posedge clk) begin
    if (en) begin
      r11_strengthened <= r10_limited * $signed({1'b0, strength_limited});
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      log_gain <= gain_t'((r11_strengthened + $signed(STRENGTHENED_W'(128))) >>> 8);
    end
  end

endmodule
