// Green reconstruction

module klt_green
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  green_cfg_t       cfg,
           klt_frame_if.unit frame,
           klt_pix_if.snk    in,
           klt_pix_if.src    out,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned STORED = 6;
  localparam int unsigned ROWS = STORED + 1;
  localparam int unsigned CENTER_ROW = STORED / 2;
  localparam int unsigned SPAN = 5;
  localparam int unsigned COLUMNS = 2 * SPAN;
  localparam int unsigned WORD_W = 2 * PIX_W;
  localparam int unsigned CODE_W = WORD_W + RAM_CHECK_W;
  localparam int unsigned OUT_LANE_W = 2 * PIX_W;
  localparam int unsigned GEN_ROWS = STORED / 2;
  localparam int unsigned FLUSH_CYCLES = 2;
  localparam int unsigned META_W = 4 + WORD_W;

  typedef logic [ROWS-1:0][1:0][PIX_W-1:0] column_word_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } slot_t;

  typedef struct packed {
    logic                  sof;
    logic                  eol;
    logic                  frame_last;
    logic                  green_lane;
    logic [1:0][PIX_W-1:0] pair;
  } meta_t;

  logic clear;

  // Input skid buffer
  logic skid_in_ready;
  logic skid_valid;
  logic skid_ready;
  logic skid_sof;
  logic skid_eol;
  logic [1:0][PIX_W-1:0] skid_data;

  // Stall control
  logic advance;
  logic line_en;
  logic [1:0] flush_count;

  // Frame and row sequencing
  logic active;
  logic live_done;
  logic live_first;
  logic [HEIGHT_W-1:0] live_row;
  logic [1:0] gen_left;
  logic [PAIR_W-1:0] gen_column;
  logic [PAIR_W-1:0] last_pair;
  logic take;
  logic take_start;
  logic frame_done;
  logic gen_issue;

  // Line buffer
  logic lb_valid;
  logic lb_first;
  logic lb_last;
  logic [WORD_W-1:0] lb_data;
  logic lb_out_valid;
  logic lb_out_first;
  logic lb_out_last;
  logic [STORED:0][WORD_W-1:0] lb_out_data;
  logic lb_corrected;
  logic lb_uncorrectable;
  logic [CODE_W-1:0] lb_inject;

  // Horizontal window
  slot_t [SPAN-1:0] window;
  column_word_t [SPAN-1:0] window_word;
  logic shift_word;
  logic shift_dummy;
  logic window_valid;
  logic [HEIGHT_W-1:0] window_row;

  // Cross selection
  logic [COLUMNS-1:0][PIX_W-1:0] center_line;
  logic [ROWS-1:0][PIX_W-1:0] row_cross;
  logic [ROWS-1:0][PIX_W-1:0] column_cross;
  logic lane0_green;
  meta_t window_meta;
  logic cross_valid;
  logic [ROWS-1:0][PIX_W-1:0] cross_row;
  logic [ROWS-1:0][PIX_W-1:0] cross_column;
  meta_t cross_meta;

  // Reconstruction result
  logic result_valid;
  logic [PIX_W-1:0] result_green;
  meta_t result_meta;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] result_case;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear = rst || frame.flush;

  klt_skid #(
      .WIDTH(2 + WORD_W)
  ) u_skid (
      .clk      (clk),
      .rst      (clear),
      .in_valid (in.valid),
      .in_ready (skid_in_ready),
      .in_data  ({in.sof, in.eol, in.data}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data ({skid_sof, skid_eol, skid_data})
  );

  // Hold ready low through the first cycle of reset as well
  assign in.ready = skid_in_ready && !rst;

  // Advance every stage while the output register can move
  assign advance = !result_valid || out.ready;
  assign line_en = advance && (flush_count == '0);

  // Take live words, start a frame only from idle, drop strays
  assign last_pair = PAIR_W'(geom.width >> 1) - 1'b1;
  assign take_start = !active && skid_valid && skid_sof;
  assign take = line_en && skid_valid && ((active && !live_done) || take_start);
  assign skid_ready = take || (!active && !skid_sof);
  assign gen_issue = line_en && active && live_done && (gen_left != '0);

  assign frame_done = out.valid && out.ready && result_meta.frame_last;

  always_ff @(posedge clk) begin
    if (clear || frame_done) begin
      active     <= 1'b0;
      live_done  <= 1'b0;
      live_first <= 1'b1;
      live_row   <= '0;
      gen_left   <= '0;
      gen_column <= '0;
    end else begin
      if (take) begin
        active     <= 1'b1;
        live_first <= skid_eol;
        if (skid_eol) begin
          live_row <= live_row + 1'b1;
          if (live_row == geom.height - 1'b1) begin
            live_done <= 1'b1;
            gen_left  <= 2'(GEN_ROWS);
          end
        end
      end

      if (gen_issue) begin
        if (gen_column == last_pair) begin
          gen_column <= '0;
          gen_left   <= gen_left - 1'b1;
        end else begin
          gen_column <= gen_column + 1'b1;
        end
      end
    end
  end

  // Feed the line buffer
  assign lb_valid = take || gen_issue;
  assign lb_first = take ? live_first : (gen_column == '0);
  assign lb_last  = take ? skid_eol : (gen_column == last_pair);
  assign lb_data  = skid_data;

  // Flip an armed fault into the next live word
  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_GREEN_ROW)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(take),
      .mask (lb_inject),
      .done (inj_done)
  );

  klt_linebuf #(
      .K    (STORED),
      .WIDTH(WORD_W),
      .DEPTH(MAX_PAIRS)
  ) u_linebuf (
      .clk          (clk),
      .rst          (clear),
      .clear        (take_start && line_en),
      .en           (line_en),
      .in_valid     (lb_valid),
      .in_first     (lb_first),
      .in_last      (lb_last),
      .in_gen       (!take),
      .in_data      (lb_data),
      .inject       (lb_inject),
      .out_valid    (lb_out_valid),
      .out_first    (lb_out_first),
      .out_last     (lb_out_last),
      .out_data     (lb_out_data),
      .corrected    (lb_corrected),
      .uncorrectable(lb_uncorrectable)
  );

  // Shift the pair columns, then two mirrored columns after every row
  assign shift_word  = line_en && lb_out_valid;
  assign shift_dummy = advance && (flush_count != '0);

  always_ff @(posedge clk) begin
    if (clear) begin
      flush_count  <= '0;
      window_valid <= 1'b0;
      for (int slot = 0; slot < SPAN; slot++) begin
        window[slot].valid <= 1'b0;
        window[slot].first <= 1'b0;
        window[slot].last  <= 1'b0;
      end
    end else if (advance) begin
      window_valid <= 1'b0;
      if (shift_word || shift_dummy) begin
        for (int slot = 1; slot < SPAN; slot++) window[slot] <= window[slot-1];
        window[0].valid <= shift_word;
        window[0].first <= shift_word && lb_out_first;
        window[0].last  <= shift_word && lb_out_last;
        window_valid    <= window[1].valid;
      end
      if (shift_word && lb_out_last) begin
        flush_count <= 2'(FLUSH_CYCLES);
      end else if (shift_dummy) begin
        flush_count <= flush_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift_word || shift_dummy) begin
      for (int slot = 1; slot < SPAN; slot++) window_word[slot] <= window_word[slot-1];
      window_word[0] <= lb_out_data;
    end
  end

  // Count output rows for the phase and the frame end
  always_ff @(posedge clk) begin
    if (clear || frame_done) begin
      window_row <= '0;
    end else if (advance && window_valid && window[2].last) begin
      window_row <= window_row + 1'b1;
    end
  end

  // Mirror the columns of the centre row at the left and right edges
  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      center_line[column] = window_word[SPAN-1-column/2][CENTER_ROW][column%2];
    end
    if (window[2].first) begin
      center_line[3] = center_line[5];
      center_line[2] = center_line[6];
      center_line[1] = center_line[7];
    end else if (window[3].first) begin
      center_line[1] = center_line[3];
    end
    if (window[2].last) begin
      center_line[6] = center_line[4];
      center_line[7] = center_line[3];
      center_line[8] = center_line[2];
    end else if (window[1].last) begin
      center_line[8] = center_line[6];
    end
  end

  // Centre on the red or blue sample of the pair
  always_comb begin
    cfa_e lane0_color;
    lane0_color = cfa_at(geom.bayer, window_row[0], 1'b0);
    lane0_green = (lane0_color == CFA_GR) || (lane0_color == CFA_GB);
    for (int offset = 0; offset < ROWS; offset++) begin
      row_cross[offset] = lane0_green ? center_line[offset+2] : center_line[offset+1];
      column_cross[offset] = window_word[2][offset][lane0_green];
    end
    window_meta.sof = (window_row == '0) && window[2].first;
    window_meta.eol = window[2].last;
    window_meta.frame_last = (window_row == geom.height - 1'b1) && window[2].last;
    window_meta.green_lane = !lane0_green;
    window_meta.pair = window_word[2][CENTER_ROW];
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      cross_valid <= 1'b0;
    end else if (advance) begin
      cross_valid <= window_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      cross_row    <= row_cross;
      cross_column <= column_cross;
      cross_meta   <= window_meta;
    end
  end

  klt_green_interp #(
      .META_W(META_W)
  ) u_interp (
      .clk         (clk),
      .rst         (clear),
      .en          (advance),
      .cfg         (cfg),
      .in_valid    (cross_valid),
      .row_cross   (cross_row),
      .column_cross(cross_column),
      .in_meta     (cross_meta),
      .out_valid   (result_valid),
      .out_green   (result_green),
      .out_meta    (result_meta),
      .out_case    (result_case)
  );

  // Drive the output pair
  assign out.valid = result_valid && !rst;
  assign out.sof   = result_meta.sof;
  assign out.eol   = result_meta.eol;
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      out.data[lane][PIX_W-1:0] = result_meta.pair[lane];
      out.data[lane][OUT_LANE_W-1:PIX_W] = (result_meta.green_lane == 1'(lane)) ?
          result_meta.pair[lane] : result_green;
    end
  end

  assign frame.idle = !active && !skid_valid;

  // Report line-buffer errors
  assign fault.corrected = CORR_W'(lb_corrected);
  always_comb begin
    fault.fault = '0;
    fault.fault[FLT_ECC_DATA] = lb_uncorrectable;
  end

endmodule
