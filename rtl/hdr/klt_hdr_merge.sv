// HDR merge arithmetic

module klt_hdr_merge
  import klt_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      en,
    input  hdr_cfg_t                                  cfg,
    input  logic     [1:0][      1:0][1:0][RAW_W-1:0] words,
    input  logic     [1:0][RAW_W-1:0]                 beat,
    input  logic                                      row_odd,
    output logic     [1:0][LIN_W-1:0]                 merged
);

  localparam int unsigned RATIO_PRODUCT_W = RAW_W + HDR_RATIO_W + 1;
  localparam int unsigned SAMPLE_HALF_W = RAW_W / 2;
  localparam int unsigned RATIO_PART_W = SAMPLE_HALF_W + HDR_RATIO_W;
  localparam int unsigned SLOPE_PRODUCT_W = RAW_W + HDR_SLOPE_W;
  localparam int unsigned WEIGHT_W = HDR_WEIGHT_FRAC + 1;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1) << HDR_WEIGHT_FRAC;
  localparam int unsigned SAMPLE_CARRY = 5;
  localparam int unsigned WEIGHT_CARRY = 4;

  typedef logic [1:0][RAW_W-1:0] raw_pair_t;
  typedef logic [1:0][LIN_W-1:0] lin_pair_t;

  logic [1:0] count;
  logic [HDR_STEPS-1:0] step_on;

  // Black level
  logic [1:0][1:0][1:0][RAW_W-1:0] quad;
  raw_pair_t own0;
  raw_pair_t own1;
  raw_pair_t own2;
  logic [1:0] clip0;
  logic [1:0] clip1;

  // Quad level and ratio products
  logic [HDR_STEPS-1:0][RAW_W-1:0] level;
  logic [HDR_STEPS-1:0][1:0][RATIO_PART_W-1:0] ratio_low;
  logic [HDR_STEPS-1:0][1:0][RATIO_PART_W-1:0] ratio_high;
  raw_pair_t level_own0;
  logic [1:0] level_clip0;
  logic [1:0] level_clip1;

  // Scaled samples and thresholds
  logic [HDR_STEPS-1:0][1:0][RATIO_PRODUCT_W-1:0] rounded;
  lin_pair_t scaled_v0;
  lin_pair_t scaled_v1;
  lin_pair_t scaled_v2;
  logic [1:0] scaled_clip0;
  logic [1:0] scaled_clip1;
  logic [HDR_STEPS-1:0] above;
  logic [HDR_STEPS-1:0] below;
  logic [HDR_STEPS-1:0][RAW_W-1:0] span;

  // Weight products
  logic [HDR_STEPS-1:0][SLOPE_PRODUCT_W-1:0] slope_product;
  logic [HDR_STEPS-1:0] product_above;
  logic [HDR_STEPS-1:0] product_below;
  lin_pair_t product_v0;
  lin_pair_t product_v1;
  logic [1:0] product_clip0;

  // Weights
  logic [HDR_STEPS-1:0][WEIGHT_W-1:0] weight;

  // Second step inputs, held until the first step has ended
  lin_pair_t [SAMPLE_CARRY-1:0] carry_v1;
  lin_pair_t [SAMPLE_CARRY-1:0] carry_v2;
  logic [SAMPLE_CARRY-1:0][1:0] carry_clip1;
  logic [WEIGHT_CARRY-1:0][WEIGHT_W-1:0] carry_weight1;
  lin_pair_t first;

  assign count = (cfg.exposures == 2'd0) ? 2'd1 : cfg.exposures;
  assign step_on[0] = (count != 2'd1);
  assign step_on[1] = (count == 2'd3);

  function automatic logic [RAW_W-1:0] less_black(logic [RAW_W-1:0] sample,
                                                  logic [RAW_W-1:0] black);
    return (sample > black) ? sample - black : '0;
  endfunction

  function automatic logic [RAW_W-1:0] largest(logic [1:0][1:0][RAW_W-1:0] values);
    logic [RAW_W-1:0] top;
    logic [RAW_W-1:0] bottom;
    top = (values[0][1] > values[0][0]) ? values[0][1] : values[0][0];
    bottom = (values[1][1] > values[1][0]) ? values[1][1] : values[1][0];
    return (bottom > top) ? bottom : top;
  endfunction

  // Subtract the black levels
  always_ff @(posedge clk) begin
    raw_pair_t sample1;
    if (en) begin
      for (int exposure = 0; exposure < 2; exposure++) begin
        for (int parity = 0; parity < 2; parity++) begin
          for (int lane = 0; lane < 2; lane++) begin
            quad[exposure][parity][lane] <= less_black(words[exposure][parity][lane],
                                                       cfg.black[exposure][{parity[0], lane[0]}]);
          end
        end
      end
      sample1 = (count == 2'd2) ? beat : words[1][row_odd];
      for (int lane = 0; lane < 2; lane++) begin
        own0[lane] <= (count == 2'd1) ? beat[lane] : less_black(
            words[0][row_odd][lane], cfg.black[0][{row_odd, lane[0]}]
        );
        own1[lane] <= less_black(sample1[lane], cfg.black[1][{row_odd, lane[0]}]);
        own2[lane] <= less_black(beat[lane], cfg.black[2][{row_odd, lane[0]}]);
        clip0[lane] <= step_on[0] && words[0][row_odd][lane] >= cfg.saturation[0];
        clip1[lane] <= step_on[1] && words[1][row_odd][lane] >= cfg.saturation[1];
      end
    end
  end

  // Quad levels and scaled exposures
  always_ff @(posedge clk) begin
    raw_pair_t shorter[HDR_STEPS];
    if (en) begin
      for (int step = 0; step < HDR_STEPS; step++) begin
        level[step] <= largest(quad[step]);
      end
      shorter[0] = own1;
      shorter[1] = own2;
      for (int step = 0; step < HDR_STEPS; step++) begin
        for (int lane = 0; lane < 2; lane++) begin
          ratio_low[step][lane] <= RATIO_PART_W'(shorter[step][lane][SAMPLE_HALF_W-1:0])
              * RATIO_PART_W'(cfg.ratio[step]);
          ratio_high[step][lane] <= RATIO_PART_W'(shorter[step][lane][RAW_W-1:SAMPLE_HALF_W])
              * RATIO_PART_W'(cfg.ratio[step]);
        end
      end
      level_own0  <= own0;
      level_clip0 <= clip0;
      level_clip1 <= clip1;
    end
  end

  // Round and clamp the scaled samples, compare the levels
  always_comb begin
    for (int step = 0; step < HDR_STEPS; step++) begin
      for (int lane = 0; lane < 2; lane++) begin
        rounded[step][lane] = (RATIO_PRODUCT_W'(ratio_low[step][lane])
            + (RATIO_PRODUCT_W'(ratio_high[step][lane]) << SAMPLE_HALF_W)
            + (RATIO_PRODUCT_W'(1) << (HDR_RATIO_FRAC - 1))) >> HDR_RATIO_FRAC;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        scaled_v0[lane] <= LIN_W'(level_own0[lane]);
        scaled_v1[lane] <= (rounded[0][lane] > RATIO_PRODUCT_W'({LIN_W{1'b1}})) ? '1 : LIN_W'(rounded[0][lane]);
        scaled_v2[lane] <= (rounded[1][lane] > RATIO_PRODUCT_W'({LIN_W{1'b1}})) ? '1 : LIN_W'(rounded[1][lane]);
      end
      for (int step = 0; step < HDR_STEPS; step++) begin
        above[step] <= level[step] >= cfg.high[step];
        below[step] <= level[step] <= cfg.low[step];
        span[step]  <= level[step] - cfg.low[step];
      end
      scaled_clip0 <= level_clip0;
      scaled_clip1 <= level_clip1;
    end
  end

  // Multiply by the slopes
  always_ff @(posedge clk) begin
    if (en) begin
      for (int step = 0; step < HDR_STEPS; step++) begin
        slope_product[step] <= SLOPE_PRODUCT_W'(span[step]) * SLOPE_PRODUCT_W'(cfg.slope[step]);
      end
      product_above <= above;
      product_below <= below;
      product_v0    <= scaled_v0;
      product_v1    <= scaled_v1;
      product_clip0 <= scaled_clip0;
    end
  end

  // Form the weights; a step that the exposure count leaves out gets none
  always_ff @(posedge clk) begin
    logic [SLOPE_PRODUCT_W-1:0] ramp;
    if (en) begin
      for (int step = 0; step < HDR_STEPS; step++) begin
        ramp = slope_product[step] >> HDR_SLOPE_SHIFT;
        if (!step_on[step] || (!product_above[step] && product_below[step])) begin
          weight[step] <= '0;
        end else if (product_above[step] || ramp > SLOPE_PRODUCT_W'(WEIGHT_ONE)) begin
          weight[step] <= WEIGHT_ONE;
        end else begin
          weight[step] <= WEIGHT_W'(ramp);
        end
      end
    end
  end

  // Hold the second step inputs
  always_ff @(posedge clk) begin
    if (en) begin
      carry_v1      <= {carry_v1[SAMPLE_CARRY-2:0], scaled_v1};
      carry_v2      <= {carry_v2[SAMPLE_CARRY-2:0], scaled_v2};
      carry_clip1   <= {carry_clip1[SAMPLE_CARRY-2:0], scaled_clip1};
      carry_weight1 <= {carry_weight1[WEIGHT_CARRY-2:0], weight[1]};
    end
  end

  // Blend long with medium or short, then that result with short
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    klt_hdr_blend u_first (
        .clk    (clk),
        .en     (en),
        .longer (product_v0[lane]),
        .shorter(product_v1[lane]),
        .bound  (product_v0[lane]),
        .clip   (product_clip0[lane]),
        .weight (weight[0]),
        .merged (first[lane])
    );

    klt_hdr_blend u_second (
        .clk    (clk),
        .en     (en),
        .longer (first[lane]),
        .shorter(carry_v2[SAMPLE_CARRY-1][lane]),
        .bound  (carry_v1[SAMPLE_CARRY-1][lane]),
        .clip   (carry_clip1[SAMPLE_CARRY-1][lane]),
        .weight (carry_weight1[WEIGHT_CARRY-1]),
        .merged (merged[lane])
    );
  end

endmodule
