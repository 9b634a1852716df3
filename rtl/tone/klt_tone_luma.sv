// Tone quad luma and logarithm

module klt_tone_luma
  import klt_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    en,
    input  bayer_e                                  bayer,
    input  logic   [           7:0]                 weight_r,
    input  logic   [           7:0]                 weight_g,
    input  logic   [           7:0]                 weight_b,
    input  logic   [           1:0][1:0][LIN_W-1:0] quad,
    output logic   [TONE_LOG_W-1:0]                 level
);

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned PART_W = LIN_W + NIBBLE_W;
  localparam int unsigned PRODUCT_W = LIN_W + 8;
  localparam int unsigned PAIR_SUM_W = PRODUCT_W + 1;
  localparam int unsigned X_W = 31;
  localparam int unsigned LEAD_W = 5;
  localparam int unsigned FRACTION_W = TONE_LOG_FRAC;
  localparam int unsigned SUM_W = TONE_LOG_W + 1;
  localparam logic [LEAD_W-1:0] LEAD_MIN = LEAD_W'(8);

  logic [1:0][1:0][7:0] weight;
  logic [3:0][1:0][PART_W-1:0] s1_part;
  logic [1:0][PAIR_SUM_W-1:0] s2_pair;
  logic [X_W-1:0] s3_x;
  logic [LEAD_W-1:0] lead;
  logic [X_W-1:0] s4_x;
  logic [LEAD_W-1:0] s4_lead;
  logic [19:0] s5_normal;
  logic [LEAD_W-1:0] s5_lead;
  logic [16:0] table_base;
  logic unused_bits;
  logic [9:0] table_step;
  logic [13:0] s6_base;
  logic [9:0] s6_step;
  logic [FRACTION_W-1:0] s6_position;
  logic [LEAD_W-1:0] s6_lead;
  logic [FRACTION_W+9:0] s7_product;
  logic [13:0] s7_base;
  logic [LEAD_W-1:0] s7_lead;
  logic [SUM_W-1:0] s8_sum;

  // Register the weight of each site. The committed weights and phase hold
  // through a frame, so the one-cycle lag never reaches a quad.
  always_ff @(posedge clk) begin
    for (int row = 0; row < 2; row++) begin
      for (int lane = 0; lane < 2; lane++) begin
        case (cfa_at(
            bayer, row[0], lane[0]
        ))
          CFA_R:   weight[row][lane] <= weight_r;
          CFA_B:   weight[row][lane] <= weight_b;
          default: weight[row][lane] <= weight_g;
        endcase
      end
    end
  end

  // Weigh the four pixels by each nibble of their weights
  always_ff @(posedge clk) begin
    if (en) begin
      for (int row = 0; row < 2; row++) begin
        for (int lane = 0; lane < 2; lane++) begin
          for (int nibble = 0; nibble < 2; nibble++) begin
            s1_part[2*row+lane][nibble] <= quad[row][lane] * weight[row][lane][nibble*NIBBLE_W+:NIBBLE_W];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int pair = 0; pair < 2; pair++) begin
        s2_pair[pair] <= PAIR_SUM_W'(s1_part[2*pair][0]) + PAIR_SUM_W'(s1_part[2*pair+1][0])
            + (PAIR_SUM_W'(s1_part[2*pair][1]) << NIBBLE_W) + (PAIR_SUM_W'(s1_part[2*pair+1][1]) << NIBBLE_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_x <= X_W'(s2_pair[0]) + X_W'(s2_pair[1]) + X_W'(256);
    end
  end

  // Find the leading one, at bit 8 or above
  always_comb begin
    lead = LEAD_MIN;
    for (int unsigned position = 9; position < X_W; position++) begin
      if (s3_x[position]) lead = LEAD_W'(position);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s4_x    <= s3_x;
      s4_lead <= lead;
    end
  end

  // Normalize so that bit 30 is set
  always_ff @(posedge clk) begin
    if (en) begin
      s5_normal <= 20'((s4_x << (LEAD_W'(X_W - 1) - s4_lead)) >> 10);
      s5_lead   <= s4_lead;
    end
  end

  // Read the table segment
  klt_tone_rom #(
      .EXP(1'b0)
  ) u_log (
      .index(s5_normal[19:14]),
      .base (table_base),
      .step (table_step)
  );

  assign unused_bits = ^table_base[16:14];

  always_ff @(posedge clk) begin
    if (en) begin
      s6_base     <= table_base[13:0];
      s6_step     <= table_step;
      s6_position <= s5_normal[13:0];
      s6_lead     <= s5_lead;
    end
  end

  // Interpolate within the segment
  always_ff @(posedge clk) begin
    if (en) begin
      s7_product <= s6_step * s6_position;
      s7_base    <= s6_base;
      s7_lead    <= s6_lead;
    end
  end

  // Every segment base is below 2^14, so the whole stops join by concatenation
  always_ff @(posedge clk) begin
    if (en) begin
      s8_sum <= {1'b0, s7_lead - LEAD_MIN, s7_base}
          + SUM_W'((s7_product + (FRACTION_W + 10)'(8192)) >> FRACTION_W);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      level <= (s8_sum > SUM_W'(TONE_LOG_MAX)) ? TONE_LOG_W'(TONE_LOG_MAX) : TONE_LOG_W'(s8_sum);
    end
  end

endmodule
