// Temporal noise filter pixel path

module klt_tnr_filter
  import klt_pkg::*;
(
    input  logic            clk,
    input  logic            rst,
    input  geom_cfg_t       geom,
    input  tnr_cfg_t        cfg,
    input  logic            flush,
    input  logic            start,
    input  logic            use_ref,
           klt_pix_if.snk   y_in,
           klt_pix_if.snk   uv_in,
           klt_pix_if.snk   y_ref,
           klt_pix_if.snk   uv_ref,
           klt_pix_if.src   y_out,
           klt_pix_if.src   uv_out,
    output logic            idle,
           klt_fault_if.src fault,
    input  inj_req_t        inj,
    output logic            inj_done
);

  localparam int unsigned LANES = 2;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned BEAT_W = 2 + LANES * YUV_W;
  localparam int unsigned PIXELS_W = 2 * LANES * YUV_W;
  localparam int unsigned CODE_W = PIXELS_W + RAM_CHECK_W;
  localparam int unsigned DIFF_W = YUV_W + 1;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned CHROMA_WORD_W = 4 * YUV_W + TNR_MOTION_W;

  // Input streams
  localparam int unsigned Y_IN = 0;
  localparam int unsigned UV_IN = 1;
  localparam int unsigned Y_REF = 2;
  localparam int unsigned UV_REF = 3;

  // Stages counted from the feed, whose slot enters the line buffer at 0
  localparam int unsigned MOTION_STAGE = 4;
  localparam int unsigned LEVEL_STAGE = MOTION_STAGE + 1;
  localparam int unsigned EVEN_STAGE = 6;
  localparam int unsigned LUMA_BLEND_STAGE = 7;
  localparam int unsigned CHROMA_LEVEL_STAGE = 7;
  localparam int unsigned LUMA_OUT_STAGE = 9;
  localparam int unsigned CHROMA_BLEND_STAGE = 9;
  localparam int unsigned LAST_STAGE = 11;

  localparam logic [LEVEL_W-1:0] LEVEL_MAX = '1;
  localparam logic [TNR_K_W-1:0] K_ONE = TNR_K_W'(TNR_K_ONE);

  typedef enum logic [1:0] {
    FEED_IDLE,
    FEED_READY,
    FEED_LIVE,
    FEED_GEN
  } feed_state_e;

  // Window word of the line buffer
  typedef struct packed {
    logic [LANES-1:0][YUV_W-1:0] prior;
    logic [LANES-1:0][YUV_W-1:0] current;
  } pixels_t;

  // Chroma of one column and its reference
  typedef struct packed {
    logic [1:0][YUV_W-1:0] prior;
    logic [1:0][YUV_W-1:0] current;
  } chroma_t;

  typedef struct packed {
    chroma_t                 chroma;
    logic [TNR_MOTION_W-1:0] peak;
  } chroma_word_t;

  // Slot of the feed, one a cycle: a window word or the tail after a row
  typedef struct packed {
    logic              tail;
    logic              odd;
    logic              top;
    logic              uv_top;
    logic              last;
    logic [PAIR_W-1:0] column;
  } slot_t;

  typedef struct packed {
    logic              sof;
    logic              eol;
    logic              odd;
    logic              uv_sof;
    logic [PAIR_W-1:0] column;
  } tag_t;

  // Motion level of a sum of differences
  function automatic logic [LEVEL_W-1:0] level_of(logic [TNR_MOTION_W-1:0] motion,
                                                  logic [TNR_SHIFT_W-1:0] shift);
    logic [TNR_MOTION_W-1:0] shifted;
    shifted = motion >> shift;
    return (shifted > TNR_MOTION_W'(LEVEL_MAX)) ? LEVEL_MAX : LEVEL_W'(shifted);
  endfunction

  // Signed difference of a sample and its reference
  function automatic logic signed [DIFF_W-1:0] difference(logic [YUV_W-1:0] current,
                                                          logic [YUV_W-1:0] prior);
    return $signed({1'b0, current}) - $signed({1'b0, prior});
  endfunction

  logic                                     en;
  logic                                     filtered;

  // Input skid buffers
  logic [STREAMS-1:0]                       skid_valid;
  logic [STREAMS-1:0]                       skid_ready;
  logic [STREAMS-1:0]                       skid_in_ready;
  logic [STREAMS-1:0]                       skid_sof;
  logic [STREAMS-1:0]                       skid_eol;
  logic [STREAMS-1:0][LANES-1:0][YUV_W-1:0] skid_data;
  logic                                     skid_reset;

  assign skid_reset = rst || flush;

  klt_skid #(
      .WIDTH(BEAT_W)
  ) u_y_skid (
      .clk      (clk),
      .rst      (skid_reset),
      .in_valid (y_in.valid),
      .in_ready (skid_in_ready[Y_IN]),
      .in_data  ({y_in.sof, y_in.eol, y_in.data}),
      .out_valid(skid_valid[Y_IN]),
      .out_ready(skid_ready[Y_IN]),
      .out_data ({skid_sof[Y_IN], skid_eol[Y_IN], skid_data[Y_IN]})
  );

  klt_skid #(
      .WIDTH(BEAT_W)
  ) u_uv_skid (
      .clk      (clk),
      .rst      (skid_reset),
      .in_valid (uv_in.valid),
      .in_ready (skid_in_ready[UV_IN]),
      .in_data  ({uv_in.sof, uv_in.eol, uv_in.data}),
      .out_valid(skid_valid[UV_IN]),
      .out_ready(skid_ready[UV_IN]),
      .out_data ({skid_sof[UV_IN], skid_eol[UV_IN], skid_data[UV_IN]})
  );

  klt_skid #(
      .WIDTH(BEAT_W)
  ) u_y_ref_skid (
      .clk      (clk),
      .rst      (skid_reset),
      .in_valid (y_ref.valid),
      .in_ready (skid_in_ready[Y_REF]),
      .in_data  ({y_ref.sof, y_ref.eol, y_ref.data}),
      .out_valid(skid_valid[Y_REF]),
      .out_ready(skid_ready[Y_REF]),
      .out_data ({skid_sof[Y_REF], skid_eol[Y_REF], skid_data[Y_REF]})
  );

  klt_skid #(
      .WIDTH(BEAT_W)
  ) u_uv_ref_skid (
      .clk      (clk),
      .rst      (skid_reset),
      .in_valid (uv_ref.valid),
      .in_ready (skid_in_ready[UV_REF]),
      .in_data  ({uv_ref.sof, uv_ref.eol, uv_ref.data}),
      .out_valid(skid_valid[UV_REF]),
      .out_ready(skid_ready[UV_REF]),
      .out_data ({skid_sof[UV_REF], skid_eol[UV_REF], skid_data[UV_REF]})
  );

  // Take no beat in a flush cycle, since the skid buffers drop it
  assign y_in.ready   = skid_in_ready[Y_IN] && !flush;
  assign uv_in.ready  = skid_in_ready[UV_IN] && !flush;
  assign y_ref.ready  = skid_in_ready[Y_REF] && !flush;
  assign uv_ref.ready = skid_in_ready[UV_REF] && !flush;

  // Choose the frame's path at its start. A flush in that cycle aborts the
  // frame, which then passes through.
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      filtered <= 1'b0;
    end else if (start) begin
      filtered <= use_ref && cfg.enable;
    end
  end

  // Feed: live rows in step with the references, the generated last row,
  // and one tail slot after every row to flush the horizontal window
  feed_state_e                state;
  logic                       tail_pending;
  logic        [HEIGHT_W-1:0] row;
  logic        [  PAIR_W-1:0] column;
  logic        [  PAIR_W-1:0] last_column;
  logic                       live;
  logic                       chroma_row;
  logic                       joined;
  logic                       word;
  logic                       take;
  logic                       gen_slot;
  logic                       tail_slot;
  slot_t                      feed_slot;
  chroma_t                    feed_chroma;
  pixels_t                    feed_pixels;

  assign last_column = PAIR_W'(geom.width[WIDTH_W-1:1] - 1'b1);
  assign live = (state == FEED_READY) || (state == FEED_LIVE);
  assign chroma_row = row[0];
  assign joined = skid_valid[Y_IN] && skid_valid[Y_REF] &&
      (!chroma_row || (skid_valid[UV_IN] && skid_valid[UV_REF]));
  assign word = !tail_pending && ((live && joined) || state == FEED_GEN);
  assign take = en && !tail_pending && live && joined;
  assign gen_slot = en && !tail_pending && state == FEED_GEN;
  assign tail_slot = en && tail_pending;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      state        <= FEED_IDLE;
      tail_pending <= 1'b0;
      row          <= '0;
      column       <= '0;
    end else if (start) begin
      state        <= (use_ref && cfg.enable) ? FEED_READY : FEED_IDLE;
      tail_pending <= 1'b0;
      row          <= '0;
      column       <= '0;
    end else if (tail_slot) begin
      tail_pending <= 1'b0;
    end else if (take || gen_slot) begin
      if (column == last_column) begin
        column       <= '0;
        row          <= row + 1'b1;
        tail_pending <= 1'b1;
        if (state == FEED_GEN) begin
          state <= FEED_IDLE;
        end else if (row + 1'b1 == geom.height) begin
          state <= FEED_GEN;
        end else begin
          state <= FEED_LIVE;
        end
      end else begin
        column <= column + 1'b1;
        state  <= (state == FEED_READY) ? FEED_LIVE : state;
      end
    end
  end

  // Release the joined beats, or pass each stream on its own
  always_comb begin
    if (filtered) begin
      skid_ready[Y_IN]   = take;
      skid_ready[Y_REF]  = take;
      skid_ready[UV_IN]  = take && chroma_row;
      skid_ready[UV_REF] = take && chroma_row;
    end else begin
      skid_ready[Y_IN]   = y_out.ready;
      skid_ready[Y_REF]  = 1'b0;
      skid_ready[UV_IN]  = uv_out.ready;
      skid_ready[UV_REF] = 1'b0;
    end
  end

  // Describe the slot. Input row r gives output row r - 1.
  always_comb begin
    feed_slot.tail      = tail_pending;
    feed_slot.odd       = !row[0];
    feed_slot.top       = (row == HEIGHT_W'(1));
    feed_slot.uv_top    = (row == HEIGHT_W'(2));
    feed_slot.last      = (column == last_column);
    feed_slot.column    = column;
    feed_pixels.current = skid_data[Y_IN];
    feed_pixels.prior   = skid_data[Y_REF];
    feed_chroma.current = skid_data[UV_IN];
    feed_chroma.prior   = skid_data[UV_REF];
  end

  // Line buffer of (cur, ref) words
  logic                 lines_valid;
  logic                 lines_first_unused;
  logic                 lines_last_unused;
  pixels_t [       2:0] window;
  logic                 lines_corrected;
  logic                 lines_error;
  logic    [CODE_W-1:0] lines_inject;
  logic                 lines_inj_done;

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_TNR_ROWS)
  ) u_lines_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(take),
      .mask (lines_inject),
      .done (lines_inj_done)
  );

  klt_linebuf #(
      .K    (2),
      .WIDTH(PIXELS_W),
      .DEPTH(MAX_PAIRS)
  ) u_lines (
      .clk          (clk),
      .rst          (skid_reset),
      .clear        (start),
      .en           (en),
      .in_valid     (word),
      .in_first     (column == '0),
      .in_last      (feed_slot.last),
      .in_gen       (state == FEED_GEN),
      .in_data      (feed_pixels),
      .inject       (lines_inject),
      .out_valid    (lines_valid),
      .out_first    (lines_first_unused),
      .out_last     (lines_last_unused),
      .out_data     (window),
      .corrected    (lines_corrected),
      .uncorrectable(lines_error)
  );

  // Carry each slot beside the line buffer
  logic    [2:1] side_valid;
  slot_t   [2:1] side_slot;
  chroma_t [2:1] side_chroma;

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      side_valid <= '0;
    end else if (en) begin
      side_valid <= {side_valid[1], word || tail_pending};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      side_slot   <= {side_slot[1], feed_slot};
      side_chroma <= {side_chroma[1], feed_chroma};
    end
  end

  // 3x3 motion of both pixels
  typedef struct packed {
    slot_t   slot;
    chroma_t chroma;
    pixels_t centre;
  } payload_t;

  logic     [                     2:0][       LANES-1:0][YUV_W-1:0] window_current;
  logic     [                     2:0][       LANES-1:0][YUV_W-1:0] window_prior;
  payload_t                                                         window_payload;
  payload_t                                                         payload4;
  logic     [               LANES-1:0][TNR_MOTION_W-1:0]            motion4;
  logic                                                             motion_busy;
  logic                                                             motion_valid;
  logic     [LAST_STAGE-1:LEVEL_STAGE]                              valid;
  tag_t     [  LAST_STAGE:LEVEL_STAGE]                              tag;
  tag_t                                                             tag4;

  always_comb begin
    for (int index = 0; index < 3; index++) begin
      window_current[index] = window[index].current;
      window_prior[index]   = window[index].prior;
    end
    window_payload = '{slot: side_slot[2], chroma: side_chroma[2], centre: window[1]};
  end

  klt_tnr_motion #(
      .PAYLOAD_W($bits(payload_t))
  ) u_motion (
      .clk        (clk),
      .rst        (skid_reset),
      .en         (en),
      .in_valid   (lines_valid),
      .in_tail    (side_valid[2] && side_slot[2].tail),
      .in_first   (side_slot[2].column == '0),
      .current    (window_current),
      .prior      (window_prior),
      .in_payload (window_payload),
      .out_valid  (motion_valid),
      .motion     (motion4),
      .out_payload(payload4),
      .busy       (motion_busy)
  );

  // Stage valid bits and tags
  logic y_valid;
  logic uv_valid;

  assign tag4 = '{
          sof: payload4.slot.top && payload4.slot.column == '0,
          eol: payload4.slot.last,
          odd: payload4.slot.odd,
          uv_sof: payload4.slot.uv_top && payload4.slot.column == '0,
          column: payload4.slot.column
      };

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      valid <= '0;
    end else if (en) begin
      valid <= {valid[LAST_STAGE-2:LEVEL_STAGE], motion_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      tag <= {tag[LAST_STAGE-1:LEVEL_STAGE], tag4};
    end
  end

  // Motion levels, the larger motion of the pair and the centre differences
  logic    [       LANES-1:0][LEVEL_W-1:0] level5;
  logic    [TNR_MOTION_W-1:0]              peak5;
  logic    [       LANES-1:0][  YUV_W-1:0] prior5;
  logic    [       LANES-1:0][ DIFF_W-1:0] diff5;
  chroma_t                                 chroma5;

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        level5[lane] <= level_of(motion4[lane], cfg.shift);
        diff5[lane]  <= difference(payload4.centre.current[lane], payload4.centre.prior[lane]);
      end
      peak5   <= (motion4[1] > motion4[0]) ? motion4[1] : motion4[0];
      prior5  <= payload4.centre.prior;
      chroma5 <= payload4.chroma;
    end
  end

  // Chroma row: even output rows write their chroma and peak motion, odd
  // rows read them back one row later
  chroma_word_t even_word;
  chroma_word_t read_word;
  logic         chroma_write;
  logic         chroma_read;
  logic         chroma_corrected;
  logic         chroma_error;
  logic         chroma_inj_done;

  assign chroma_read = en && motion_valid && tag4.odd;
  assign chroma_write = en && valid[LEVEL_STAGE] && !tag[LEVEL_STAGE].odd;
  assign even_word = '{chroma: chroma5, peak: peak5};

  klt_tnr_chroma #(
      .WIDTH(CHROMA_WORD_W)
  ) u_chroma (
      .clk          (clk),
      .rst          (rst),
      .clear        (flush),
      .en           (en),
      .write        (chroma_write),
      .write_addr   (tag[LEVEL_STAGE].column),
      .write_data   (even_word),
      .read         (chroma_read),
      .read_addr    (tag4.column),
      .read_data    (read_word),
      .corrected    (chroma_corrected),
      .uncorrectable(chroma_error),
      .inj          (inj),
      .inj_done     (chroma_inj_done)
  );

  // Luma weights
  logic [LANES-1:0][TNR_K_W-1:0] luma_k;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_luma_weight
    klt_tnr_weight #(
        .LEVEL_W(LEVEL_W)
    ) u_weight (
        .clk    (clk),
        .en     (en),
        .entries(cfg.luma_table),
        .level  (level5[lane]),
        .k      (luma_k[lane])
    );
  end

  // Carry the luma samples to the blend
  logic [LUMA_BLEND_STAGE:EVEN_STAGE][LANES-1:0][ YUV_W-1:0] luma_prior;
  logic [LUMA_BLEND_STAGE:EVEN_STAGE][LANES-1:0][DIFF_W-1:0] luma_diff;

  always_ff @(posedge clk) begin
    if (en) begin
      luma_prior <= {luma_prior[LUMA_BLEND_STAGE-1:EVEN_STAGE], prior5};
      luma_diff  <= {luma_diff[LUMA_BLEND_STAGE-1:EVEN_STAGE], diff5};
    end
  end

  // Luma blends
  logic [LANES-1:0][YUV_W-1:0] luma_blend;
  logic [LAST_STAGE:LUMA_OUT_STAGE+1][LANES-1:0][YUV_W-1:0] luma_out;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_luma_blend
    klt_tnr_blend u_blend (
        .clk  (clk),
        .en   (en),
        .k    (luma_k[lane]),
        .prior(luma_prior[LUMA_BLEND_STAGE][lane]),
        .diff (luma_diff[LUMA_BLEND_STAGE][lane]),
        .out  (luma_blend[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (en) begin
      luma_out <= {luma_out[LAST_STAGE-1:LUMA_OUT_STAGE+1], luma_blend};
    end
  end

  // Even-row word and the odd row's larger level
  chroma_word_t               even6;
  logic         [LEVEL_W-1:0] odd_level6;

  always_ff @(posedge clk) begin
    if (en) begin
      even6      <= read_word;
      odd_level6 <= (level5[1] > level5[0]) ? level5[1] : level5[0];
    end
  end

  // Chroma level over the 2x2 block. The level never falls as the motion
  // grows, so the largest level is the level of the largest motion.
  logic [CHROMA_BLEND_STAGE:CHROMA_LEVEL_STAGE][1:0][YUV_W-1:0] chroma_prior;
  logic [CHROMA_BLEND_STAGE:CHROMA_LEVEL_STAGE][1:0][DIFF_W-1:0] chroma_diff;
  logic [LEVEL_W-1:0] chroma_level7;
  logic [LEVEL_W-1:0] even_level;

  assign even_level = level_of(even6.peak, cfg.shift);

  always_ff @(posedge clk) begin
    if (en) begin
      chroma_level7 <= (even_level > odd_level6) ? even_level : odd_level6;
      for (int plane = 0; plane < 2; plane++) begin
        chroma_prior[CHROMA_LEVEL_STAGE][plane] <= even6.chroma.prior[plane];
        chroma_diff[CHROMA_LEVEL_STAGE][plane] <= difference(
            even6.chroma.current[plane], even6.chroma.prior[plane]
        );
      end
      for (int stage = CHROMA_LEVEL_STAGE + 1; stage <= CHROMA_BLEND_STAGE; stage++) begin
        chroma_prior[stage] <= chroma_prior[stage-1];
        chroma_diff[stage]  <= chroma_diff[stage-1];
      end
    end
  end

  // Chroma weight, 256 with chroma filtering off
  logic [TNR_K_W-1:0] chroma_table_k;
  logic [TNR_K_W-1:0] chroma_k;

  klt_tnr_weight #(
      .LEVEL_W(LEVEL_W)
  ) u_chroma_weight (
      .clk    (clk),
      .en     (en),
      .entries(cfg.chroma_table),
      .level  (chroma_level7),
      .k      (chroma_table_k)
  );

  assign chroma_k = cfg.chroma_enable ? chroma_table_k : K_ONE;

  // Chroma blends
  logic [1:0][YUV_W-1:0] chroma_out;

  for (genvar plane = 0; plane < 2; plane++) begin : g_chroma_blend
    klt_tnr_blend u_blend (
        .clk  (clk),
        .en   (en),
        .k    (chroma_k),
        .prior(chroma_prior[CHROMA_BLEND_STAGE][plane]),
        .diff (chroma_diff[CHROMA_BLEND_STAGE][plane]),
        .out  (chroma_out[plane])
    );
  end

  // Output stage: a luma beat and its chroma beat are held until each is taken
  assign en = (!y_valid || y_out.ready) && (!uv_valid || uv_out.ready);

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      y_valid  <= 1'b0;
      uv_valid <= 1'b0;
    end else if (en) begin
      y_valid  <= valid[LAST_STAGE-1];
      uv_valid <= valid[LAST_STAGE-1] && tag[LAST_STAGE-1].odd;
    end else begin
      y_valid  <= y_valid && !y_out.ready;
      uv_valid <= uv_valid && !uv_out.ready;
    end
  end

  always_comb begin
    if (filtered) begin
      y_out.valid  = y_valid;
      y_out.sof    = tag[LAST_STAGE].sof;
      y_out.eol    = tag[LAST_STAGE].eol;
      y_out.data   = luma_out[LAST_STAGE];
      uv_out.valid = uv_valid;
      uv_out.sof   = tag[LAST_STAGE].uv_sof;
      uv_out.eol   = tag[LAST_STAGE].eol;
      uv_out.data  = chroma_out;
    end else begin
      y_out.valid  = skid_valid[Y_IN];
      y_out.sof    = skid_sof[Y_IN];
      y_out.eol    = skid_eol[Y_IN];
      y_out.data   = skid_data[Y_IN];
      uv_out.valid = skid_valid[UV_IN];
      uv_out.sof   = skid_sof[UV_IN];
      uv_out.eol   = skid_eol[UV_IN];
      uv_out.data  = skid_data[UV_IN];
    end
  end

  // Idle once no beat or stored row waits
  assign idle = (state == FEED_IDLE || state == FEED_READY) && !tail_pending &&
      (skid_valid == '0) && (side_valid == '0) && !motion_busy && (valid == '0) &&
      !y_valid && !uv_valid;

  // Report errors from flops
  logic [CORR_W:0] corrected_sum;
  logic [FAULT_W-1:0] fault_now;

  assign corrected_sum = (CORR_W + 1)'(lines_corrected) + (CORR_W + 1)'(chroma_corrected);

  always_comb begin
    fault_now = '0;
    fault_now[FLT_ECC_DATA] = lines_error || chroma_error;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fault.corrected <= '0;
      fault.fault     <= '0;
    end else begin
      fault.corrected <= corrected_sum[CORR_W] ? '1 : corrected_sum[CORR_W-1:0];
      fault.fault     <= fault_now;
    end
  end

  assign inj_done = lines_inj_done || chroma_inj_done;

  logic unused_flags;
  assign unused_flags = ^{skid_sof[Y_REF], skid_eol[Y_REF], skid_sof[UV_REF], skid_eol[UV_REF],
                          lines_first_unused, lines_last_unused, payload4.slot.tail, geom.bayer};

endmodule
