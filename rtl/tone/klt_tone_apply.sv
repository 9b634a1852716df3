// Tone gain multiply

module klt_tone_apply
  import klt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     en,
    input  logic signed [TONE_GAIN_W-1:0]            log_gain,
    input  logic        [            1:0][LIN_W-1:0] pixel,
    output logic        [            1:0][LIN_W-1:0] scaled
);

  localparam int unsigned BASE_W = 17;
  localparam int unsigned STEP_W = 10;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned GAIN_W = 17;
  localparam int unsigned SHIFTED_W = BASE_W + 9;
  localparam int unsigned HALF_W = LIN_W / 2;
  localparam int unsigned PART_W = HALF_W + GAIN_W;
  localparam int unsigned SUM_W = LIN_W + GAIN_W + 1;
  localparam int unsigned PIXEL_DELAY = 4;
  localparam logic [SUM_W-1:0] ROUND = SUM_W'(1) << (TONE_GAIN_FRAC - 1);
  localparam logic [SUM_W-1:0] PIXEL_MAX = SUM_W'((1 << LIN_W) - 1);

  logic signed [4:0] whole_stops;
  logic [BASE_W-1:0] table_base;
  logic [STEP_W-1:0] table_step;
  logic [BASE_W-1:0] s1_base;
  logic [STEP_W-1:0] s1_step;
  logic [5:0] s1_position;
  logic [SHIFT_W-1:0] s1_shift;
  logic [STEP_W+5:0] s2_product;
  logic [BASE_W-1:0] s2_base;
  logic [SHIFT_W-1:0] s2_shift;
  logic [BASE_W-1:0] s3_fine;
  logic [SHIFT_W-1:0] s3_shift;
  logic [SHIFTED_W-1:0] shifted;
  logic [GAIN_W-1:0] s4_gain;
  logic [PIXEL_DELAY-1:0][1:0][LIN_W-1:0] pixel_delay;
  logic [1:0][PART_W-1:0] s5_low;
  logic [1:0][PART_W-1:0] s5_high;
  logic [1:0][SUM_W-1:0] sum;
  logic [1:0] clipped;

  // Split the log gain into whole stops and a table position
  assign whole_stops = 5'(log_gain >>> TONE_GAIN_FRAC);

  klt_tone_rom #(
      .EXP(1'b1)
  ) u_exp (
      .index(log_gain[TONE_GAIN_FRAC-1:6]),
      .base (table_base),
      .step (table_step)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      s1_base     <= table_base;
      s1_step     <= table_step;
      s1_position <= log_gain[5:0];
      s1_shift    <= SHIFT_W'(whole_stops + 5'sd4);
    end
  end

  // Interpolate the fractional gain
  always_ff @(posedge clk) begin
    if (en) begin
      s2_product <= s1_step * s1_position;
      s2_base    <= s1_base;
      s2_shift   <= s1_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_fine  <= s2_base + BASE_W'((s2_product + (STEP_W + 6)'(32)) >> 6);
      s3_shift <= s2_shift;
    end
  end

  // Scale by the whole stops
  assign shifted = (SHIFTED_W'(s3_fine) << s3_shift) + SHIFTED_W'(64);

  always_ff @(posedge clk) begin
    if (en) begin
      s4_gain <= GAIN_W'(shifted >> 7);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      pixel_delay <= {pixel_delay[PIXEL_DELAY-2:0], pixel};
    end
  end

  // Multiply in two half products
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        s5_low[lane]  <= pixel_delay[PIXEL_DELAY-1][lane][HALF_W-1:0] * s4_gain;
        s5_high[lane] <= pixel_delay[PIXEL_DELAY-1][lane][LIN_W-1:HALF_W] * s4_gain;
      end
    end
  end

  // Round and clip to 20 bits
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      sum[lane] = (SUM_W'(s5_low[lane]) + (SUM_W'(s5_high[lane]) << HALF_W) + ROUND) >> TONE_GAIN_FRAC;
      clipped[lane] = (sum[lane] > PIXEL_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        scaled[lane] <= clipped[lane] ? '1 : LIN_W'(sum[lane]);
      end
    end
  end

endmodule
