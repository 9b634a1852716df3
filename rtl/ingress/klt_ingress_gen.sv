// Test frame generator

module klt_ingress_gen
  import klt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 start,
    input  logic                                 stop,
    input  logic                                 hold,
    input  geom_cfg_t                            geom,
    input  test_pattern_e                        pattern,
    input  logic          [EXP_W-1:0]            exposures,
    input  logic                                 pair,
    output logic                                 busy,
    output logic                                 valid,
    output logic                                 sof,
    output logic                                 eol,
    output logic          [EXP_W-1:0]            exposure,
    output logic          [      1:0][RAW_W-1:0] data
);

  localparam int unsigned GAP = 16;
  localparam int unsigned GAP_W = $clog2(GAP + 1);
  localparam int unsigned BAR_W = WIDTH_W - 4;
  localparam int unsigned LFSR_W = 16;
  localparam int unsigned HISTORY = 2 * (MAX_EXPOSURES - 1);
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [RAW_W-1:0] RAMP_X = 12'd67;
  localparam logic [RAW_W-1:0] RAMP_PAIR = 12'd134;
  localparam logic [RAW_W-1:0] RAMP_Y = 12'd131;
  localparam logic [RAW_W-1:0] RAMP_STAGGER = 12'd262;
  localparam logic [RAW_W-1:0] RAMP_STAGGER_TWICE = 12'd524;
  localparam logic [RAW_W-1:0] WHITE = '1;

  typedef struct packed {
    logic [LFSR_W-1:0]     lfsr;
    logic [1:0][RAW_W-1:0] tail;
  } row_t;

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
  logic [EXP_W-1:0] last_exposure;
  logic [PAIR_W-1:0] last_pair;
  logic [HEIGHT_W-1:0] height_q;
  logic [BAR_W-1:0] last_bar_pair;

  // Slot and line
  logic load;
  logic again;
  logic second_due;
  logic running;
  logic seeking;
  logic [GAP_W-1:0] gap;
  logic [HEIGHT_W-1:0] slot;
  logic [EXP_W-1:0] slot_exposure;
  logic [HEIGHT_W-1:0] offset;
  logic line_exists;
  logic [PAIR_W-1:0] column;
  logic [HEIGHT_W-1:0] row;
  logic [2:0] bar;
  logic [BAR_W-1:0] bar_pair;
  logic emit;
  logic line_end;
  logic frame_end;
  logic step;
  logic slot_end;

  // Rows of exposure 0 that the later exposures repeat
  row_t slot_row;
  row_t [HISTORY-1:0] history;
  row_t repeated;

  // Pattern state
  logic [RAW_W-1:0] ramp;
  logic [RAW_W-1:0] ramp_slot;
  logic [RAW_W-1:0] stagger_ramp;
  logic [LFSR_W-1:0] lfsr;
  logic [LFSR_W-1:0] lfsr_row;
  logic [LFSR_W-1:0] lfsr_next;
  logic [1:0][RAW_W-1:0] pixels;
  logic [1:0][RAW_W-1:0] previous;
  logic [1:0][RAW_W-1:0] shifted;

  assign emit = running && !seeking && gap == '0 && !hold;
  assign line_end = column == last_pair;
  assign frame_end = line_end && slot_exposure == last_exposure && row == height_q - 1'b1;
  assign lfsr_next = lfsr_step(lfsr);
  assign busy = load || running || valid;
  assign again = emit && frame_end && second_due;

  // Find the line of the slot. Exposure e sends line t - 2e in slot t.
  assign offset = HEIGHT_W'({slot_exposure, 1'b0});
  assign line_exists = slot >= offset && slot < height_q + offset;
  assign step = (emit && line_end && !frame_end) || (running && seeking && !line_exists);
  assign slot_end = slot_exposure == last_exposure;

  always_comb begin
    case (slot_exposure)
      EXP_W'(1): stagger_ramp = RAMP_STAGGER;
      EXP_W'(2): stagger_ramp = RAMP_STAGGER_TWICE;
      default:   stagger_ramp = '0;
    endcase
  end
  assign repeated = (slot_exposure == EXP_W'(1)) ? history[1] : history[3];

  // Run one frame per start, or two back to back for a pair. The second
  // frame starts over from slot 0 behind the last line's idle cycles.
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
      seeking <= 1'b0;
      valid   <= 1'b0;
      gap     <= '0;
    end else if (load) begin
      running <= 1'b1;
      seeking <= 1'b0;
      valid   <= 1'b0;
      gap     <= '0;
    end else begin
      valid <= emit;
      if (emit && frame_end && !second_due) running <= 1'b0;
      if (step) begin
        seeking <= 1'b1;
      end else if (seeking && line_exists) begin
        seeking <= 1'b0;
      end
      if (emit && line_end) begin
        gap <= GAP_W'(GAP);
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
    end
  end

  // Latch the settings
  always_ff @(posedge clk) begin
    if (load) begin
      pattern_q     <= pattern;
      bayer_q       <= geom.bayer;
      last_exposure <= (exposures == '0) ? '0 : exposures - 1'b1;
      last_pair     <= geom.width[WIDTH_W-1:1] - 1'b1;
      height_q      <= geom.height;
      last_bar_pair <= geom.width[WIDTH_W-1:4] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || stop || start) begin
      second_due <= 1'b0;
    end else if (load) begin
      second_due <= pair;
    end else if (again) begin
      second_due <= 1'b0;
    end
  end

  // Step through the slots
  always_ff @(posedge clk) begin
    if (load || again) begin
      slot          <= '0;
      slot_exposure <= '0;
      ramp_slot     <= '0;
      lfsr_row      <= LFSR_SEED;
      slot_row      <= '{lfsr: LFSR_SEED, tail: '0};
      history       <= '0;
    end else begin
      if (step) begin
        if (slot_end) begin
          slot          <= slot + 1'b1;
          slot_exposure <= '0;
          ramp_slot     <= ramp_slot + RAMP_Y;
          history       <= {history[HISTORY-2:0], slot_row};
        end else begin
          slot_exposure <= slot_exposure + 1'b1;
        end
      end

      // Keep the start and the last pair of exposure 0's row
      if (running && seeking && line_exists && slot_exposure == '0) slot_row.lfsr <= lfsr_row;
      if (emit && line_end && slot_exposure == '0) begin
        slot_row.tail <= pixels;
        lfsr_row      <= lfsr_step(lfsr_next);
      end
    end
  end

  // Set up each line and step through it. A later exposure repeats the row
  // of exposure 0 shifted right, so its first pair takes the last pair of
  // that row, kept since exposure 0 sent it.
  always_ff @(posedge clk) begin
    if (load || again) begin
      column   <= '0;
      row      <= '0;
      bar      <= '0;
      bar_pair <= '0;
      ramp     <= '0;
      lfsr     <= LFSR_SEED;
    end else if (running && seeking && line_exists) begin
      column   <= '0;
      row      <= slot - offset;
      bar      <= '0;
      bar_pair <= '0;
      ramp     <= ramp_slot - stagger_ramp;
      lfsr     <= (slot_exposure == '0) ? lfsr_row : repeated.lfsr;
      previous <= repeated.tail;
    end else if (emit) begin
      lfsr     <= lfsr_step(lfsr_next);
      previous <= pixels;
      if (!line_end) begin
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

  // Form the pair of exposure 0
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

  // Shift right by the exposure index
  always_comb begin
    case (slot_exposure)
      EXP_W'(1): shifted = {pixels[0], previous[1]};
      EXP_W'(2): shifted = previous;
      default:   shifted = pixels;
    endcase
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      sof      <= column == '0 && row == '0;
      eol      <= line_end;
      exposure <= slot_exposure;
      data     <= shifted;
    end
  end

endmodule
