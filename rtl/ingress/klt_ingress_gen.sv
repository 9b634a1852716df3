// Test frame generator

module klt_ingress_gen
  import klt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           start,
    input  logic                           stop,
    input  logic                           hold,
    input  geom_cfg_t                      geom,
    input  test_pattern_e                  pattern,
    output logic                           busy,
    output logic                           valid,
    output logic                           sof,
    output logic                           eol,
    output logic          [1:0][RAW_W-1:0] data
);

  localparam int unsigned GAP = 16;
  localparam int unsigned GAP_W = $clog2(GAP + 1);
  localparam int unsigned BAR_W = WIDTH_W - 4;
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [RAW_W-1:0] RAMP_X = 12'd67;
  localparam logic [RAW_W-1:0] RAMP_PAIR = 12'd134;
  localparam logic [RAW_W-1:0] RAMP_Y = 12'd131;
  localparam logic [RAW_W-1:0] WHITE = '1;

  function automatic logic [LFSR_W-1:0] lfsr_step(logic [LFSR_W-1:0] state);
    return (state >> 1) ^ (state[0] ? LFSR_TAPS : '0);
  endfunction

  // Bars run white, yellow, cyan, green, magenta, red, blue, black
  function automatic logic bar_has(logic [2:0] bar, cfa_e site);
    case (site)
      CFA_R:   return !bar[1];
      CFA_B:   return !bar[0];
      default: return !bar[2];
    endcase
  endfunction

  // Frame settings
  test_pattern_e pattern_q;
  bayer_e bayer_q;
  logic [PAIR_W-1:0] last_pair;
  logic [HEIGHT_W-1:0] last_row;
  logic [BAR_W-1:0] last_bar_pair;

  // Position
  logic load;
  logic running;
  logic first;
  logic [GAP_W-1:0] gap;
  logic [PAIR_W-1:0] column;
  logic [HEIGHT_W-1:0] row;
  logic [2:0] bar;
  logic [BAR_W-1:0] bar_pair;
  logic emit;
  logic line_end;
  logic frame_end;

  // Pattern state
  logic [RAW_W-1:0] ramp;
  logic [RAW_W-1:0] ramp_line;
  logic [LFSR_W-1:0] lfsr;
  logic [LFSR_W-1:0] lfsr_next;
  logic [1:0][RAW_W-1:0] pixels;

  assign emit = running && gap == '0 && !hold;
  assign line_end = column == last_pair;
  assign frame_end = line_end && row == last_row;
  assign lfsr_next = lfsr_step(lfsr);
  assign busy = load || running || valid;

  // Run one frame per start
  // The settings are taken in the cycle after the start, because the shadow
  // set loaded at the start reaches geom and pattern only then.
  always_ff @(posedge clk) begin
    if (rst || stop) begin
      load <= 1'b0;
    end else begin
      load <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || stop || start) begin
      running <= 1'b0;
      valid   <= 1'b0;
      gap     <= '0;
    end else if (load) begin
      running <= 1'b1;
      valid   <= 1'b0;
      gap     <= '0;
    end else begin
      valid <= emit;
      if (emit && frame_end) running <= 1'b0;
      if (emit && line_end) begin
        gap <= GAP_W'(GAP);
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
    end
  end

  // Latch the geometry and step through the frame
  always_ff @(posedge clk) begin
    if (load) begin
      pattern_q     <= pattern;
      bayer_q       <= geom.bayer;
      last_pair     <= geom.width[WIDTH_W-1:1] - 1'b1;
      last_row      <= geom.height - 1'b1;
      last_bar_pair <= geom.width[WIDTH_W-1:4] - 1'b1;
      first         <= 1'b1;
      column        <= '0;
      row           <= '0;
      bar           <= '0;
      bar_pair      <= '0;
      ramp          <= '0;
      ramp_line     <= '0;
      lfsr          <= LFSR_SEED;
    end else if (emit) begin
      first <= 1'b0;
      lfsr  <= lfsr_step(lfsr_next);
      if (line_end) begin
        column    <= '0;
        row       <= row + 1'b1;
        bar       <= '0;
        bar_pair  <= '0;
        ramp      <= ramp_line + RAMP_Y;
        ramp_line <= ramp_line + RAMP_Y;
      end else begin
        column <= column + 1'b1;
        ramp   <= ramp + RAMP_PAIR;
        if (bar_pair == last_bar_pair) begin
          bar      <= bar + 1'b1;
          bar_pair <= '0;
        end else begin
          bar_pair <= bar_pair + 1'b1;
        end
      end
    end
  end

  // Form the pair
  always_comb begin
    case (pattern_q)
      TEST_BARS: begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          pixels[lane] = bar_has(bar, cfa_at(bayer_q, row[0], lane[0])) ? WHITE : '0;
        end
      end
      TEST_RAMP: begin
        pixels[0] = ramp;
        pixels[1] = ramp + RAMP_X;
      end
      TEST_LFSR: begin
        pixels[0] = lfsr[RAW_W-1:0];
        pixels[1] = lfsr_next[RAW_W-1:0];
      end
      default: begin
        pixels[0] = {RAW_W{column[2] ^ row[3]}};
        pixels[1] = {RAW_W{column[2] ^ row[3]}};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      sof  <= first;
      eol  <= line_end;
      data <= pixels;
    end
  end

endmodule
