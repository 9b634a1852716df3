// Local tone mapping

module klt_tone
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  tone_cfg_t        cfg,
           klt_frame_if.unit frame,
           klt_tone_if.unit  seq,
           klt_pix_if.snk    in,
           klt_pix_if.src    out,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned IN_W = 2 * LIN_W + 2;
  localparam int unsigned QUAD_ROW_W = HEIGHT_W - 1;
  localparam int unsigned PAIR_DATA_W = 2 * LIN_W;

  // Stages after the input beat
  localparam int unsigned LUMA_STAGE = 2;
  localparam int unsigned LUMA_LATENCY = 9;
  localparam int unsigned LEVEL_STAGE = LUMA_STAGE + LUMA_LATENCY;
  localparam int unsigned LOOKUP_STAGE = LEVEL_STAGE - TONE_LOOKUP_LATENCY;
  localparam int unsigned WEIGHT_LATENCY = 23;
  localparam int unsigned ROW_STAGE = LEVEL_STAGE + WEIGHT_LATENCY;
  localparam int unsigned APPLY_LATENCY = 6;
  localparam int unsigned PWL_LATENCY = 5;
  localparam int unsigned BACK_STAGES = 1 + APPLY_LATENCY + PWL_LATENCY;

  typedef struct packed {
    logic first;
    logic odd;
    logic drain;
    logic emit;
    logic fetch;
    logic sof;
    logic eol;
    logic last;
    logic [PAIR_W-1:0] column;
    logic [QUAD_ROW_W-1:0] quad_row;
  } beat_t;

  typedef struct packed {
    logic sof;
    logic eol;
    logic last;
  } flags_t;

  typedef enum logic [1:0] {
    IDLE,
    LIVE,
    DRAIN
  } feed_state_e;

  // Input skid
  logic skid_reset;
  logic skid_valid;
  logic skid_ready;
  logic skid_sof;
  logic skid_eol_unused;
  logic [1:0][LIN_W-1:0] skid_data;

  // Feed
  logic en;
  feed_state_e state;
  logic take;
  logic drain_beat;
  logic enter;
  logic frame_start;
  logic [PAIR_W-1:0] column;
  logic [PAIR_W-1:0] last_column;
  logic [HEIGHT_W-1:0] row;
  logic [HEIGHT_W-1:0] entry_row;
  beat_t entry;

  // Front stages up to the odd-row RAM
  logic [ROW_STAGE:1] valid;
  beat_t [ROW_STAGE:1] beat;
  logic [ROW_STAGE:1][PAIR_DATA_W-1:0] odd_pair;
  logic [ROW_STAGE:LUMA_STAGE][PAIR_DATA_W-1:0] even_pair;
  logic [1:0] row_flag;

  // Line buffer
  logic [1:0] ram_access;
  logic [1:0] ram_write;
  logic [1:0][PAIR_W-1:0] ram_addr;
  logic [1:0][TONE_WORD_W-1:0] ram_write_data;
  logic [1:0][TONE_WORD_W-1:0] ram_read_data;
  logic [CORR_W-1:0] lines_corrected;
  logic lines_error;
  logic lines_inj_done;
  logic even_read;

  // Gain path
  logic [TONE_LOG_W-1:0] level;
  tone_node_t [3:0] node;
  logic [3:0][TONE_WEIGHT_W-1:0] spatial;
  logic signed [TONE_GAIN_W-1:0] log_gain;
  logic look_valid;
  logic stat_valid;
  logic grid_busy;
  logic [CORR_W-1:0] grid_corrected;
  logic grid_error;
  logic grid_inj_done;

  // Back stages from the odd-row RAM to the output
  logic [BACK_STAGES:0] back_valid;
  flags_t [BACK_STAGES:0] back_flags;
  logic held_odd;
  logic [1:0][PAIR_DATA_W-1:0] held_pair;
  logic signed [TONE_GAIN_W-1:0] held_gain[2];
  logic [PAIR_DATA_W-1:0] emit_pair;
  logic signed [TONE_GAIN_W-1:0] emit_gain;
  logic [1:0][LIN_W-1:0] scaled;
  logic [1:0][PIX_W-1:0] pwl_data;

  // Output
  logic out_valid;
  logic out_last;
  logic [1:0] frames;
  logic [CORR_W:0] corrected_sum;

  // Take input through the skid buffer
  assign skid_reset = rst || frame.flush;

  klt_skid #(
      .WIDTH(IN_W)
  ) u_skid (
      .clk      (clk),
      .rst      (skid_reset),
      .in_valid (in.valid),
      .in_ready (in.ready),
      .in_data  ({in.sof, in.eol, in.data}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data ({skid_sof, skid_eol_unused, skid_data})
  );

  // One enable for every stage
  assign en = !out_valid || out.ready;

  // Take pairs from SOF to the last row, then replay the stored last row.
  // Pairs ahead of a SOF are dropped.
  assign take = en && skid_valid && (state == LIVE || (state == IDLE && skid_sof));
  assign skid_ready = en && (state != DRAIN);
  assign drain_beat = en && (state == DRAIN);
  assign enter = take || drain_beat;
  assign frame_start = take && (state == IDLE);
  assign last_column = PAIR_W'(geom.width[WIDTH_W-1:1] - 1'b1);
  assign entry_row = (state == IDLE) ? '0 : row;

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      state  <= IDLE;
      column <= '0;
      row    <= '0;
    end else if (enter) begin
      if (state == IDLE) state <= LIVE;
      if (column == last_column) begin
        column <= '0;
        row    <= entry_row + 1'b1;
        if (state == DRAIN) begin
          state <= IDLE;
          row   <= '0;
        end else if (entry_row + 1'b1 == geom.height) begin
          state <= DRAIN;
        end
      end else begin
        column <= column + 1'b1;
      end
    end
  end

  // Describe the pair that this beat emits: the same column of the row above
  always_comb begin
    entry.first = (state == IDLE);
    entry.odd = entry_row[0];
    entry.drain = (state == DRAIN);
    entry.emit = (entry_row != '0);
    entry.fetch = !entry_row[0] && (entry_row != '0);
    entry.sof = (entry_row == HEIGHT_W'(1)) && (column == '0);
    entry.eol = (column == last_column);
    entry.last = (state == DRAIN) && (column == last_column);
    entry.column = column;
    entry.quad_row = entry_row[HEIGHT_W-1:1];
  end

  // Front stage valid bits and beat fields
  always_ff @(posedge clk) begin
    if (skid_reset) begin
      valid <= '0;
    end else if (en) begin
      valid <= {valid[ROW_STAGE-1:1], enter};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      beat[1] <= entry;
      for (int stage = 2; stage <= ROW_STAGE; stage++) begin
        beat[stage] <= beat[stage-1];
      end
      odd_pair[1] <= skid_data;
      for (int stage = 2; stage <= ROW_STAGE; stage++) begin
        odd_pair[stage] <= odd_pair[stage-1];
      end
      // A RAM word is taken in the first en-cycle after its read. No access
      // is made while en is low, so the macro output holds over a stall.
      even_pair[LUMA_STAGE] <= even_read ? ram_read_data[0][PAIR_DATA_W-1:0] : '0;
      for (int stage = LUMA_STAGE + 1; stage <= ROW_STAGE; stage++) begin
        even_pair[stage] <= even_pair[stage-1];
      end
    end
  end

  // Access RAM 0 at the input beat and RAM 1 at the row stage
  assign ram_access[0] = enter && !entry.drain && (!entry.odd || row_flag[0]);
  assign ram_write[0] = !entry.odd;
  assign ram_addr[0] = entry.column;
  assign ram_write_data[0] = TONE_WORD_W'(skid_data);

  assign ram_access[1] = en && valid[ROW_STAGE] && (beat[ROW_STAGE].odd || (beat[ROW_STAGE].fetch && row_flag[1]));
  assign ram_write[1] = beat[ROW_STAGE].odd;
  assign ram_addr[1] = beat[ROW_STAGE].column;
  assign ram_write_data[1] = {log_gain, odd_pair[ROW_STAGE]};

  // Flag each RAM while it holds a row of the current frame
  always_ff @(posedge clk) begin
    if (skid_reset) begin
      row_flag <= '0;
    end else begin
      if (ram_access[0] && ram_write[0]) begin
        row_flag[0] <= 1'b1;
      end
      if (en && valid[ROW_STAGE] && beat[ROW_STAGE].first) begin
        row_flag[1] <= 1'b0;
      end else if (ram_access[1] && ram_write[1]) begin
        row_flag[1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      even_read <= 1'b0;
    end else if (en) begin
      even_read <= ram_access[0] && !ram_write[0];
    end
  end

  klt_tone_lines u_lines (
      .clk          (clk),
      .rst          (rst),
      .clear        (skid_reset),
      .en           (en),
      .access       (ram_access),
      .write        (ram_write),
      .addr         (ram_addr),
      .write_data   (ram_write_data),
      .read_data    (ram_read_data),
      .corrected    (lines_corrected),
      .uncorrectable(lines_error),
      .inj          (inj),
      .inj_done     (lines_inj_done)
  );

  // Quad luma and its logarithm
  klt_tone_luma u_luma (
      .clk     (clk),
      .en      (en),
      .bayer   (geom.bayer),
      .weight_r(cfg.weight_r),
      .weight_g(cfg.weight_g),
      .weight_b(cfg.weight_b),
      .quad    ({odd_pair[LUMA_STAGE], even_pair[LUMA_STAGE]}),
      .level   (level)
  );

  // Look up the nodes of each quad and feed the zone sums
  assign look_valid = valid[LOOKUP_STAGE] && beat[LOOKUP_STAGE].odd;
  assign stat_valid = valid[LEVEL_STAGE] && beat[LEVEL_STAGE].odd;

  klt_tone_grid u_grid (
      .clk          (clk),
      .rst          (rst),
      .en           (en),
      .flush        (frame.flush),
      .geom         (geom),
      .cfg          (cfg),
      .seq          (seq),
      .frame_start  (frame_start),
      .look_valid   (look_valid),
      .look_col     (beat[LOOKUP_STAGE].column),
      .look_row     (beat[LOOKUP_STAGE].quad_row),
      .node         (node),
      .spatial      (spatial),
      .stat_valid   (stat_valid),
      .stat_col     (beat[LEVEL_STAGE].column),
      .stat_row     (beat[LEVEL_STAGE].quad_row),
      .stat_level   (level),
      .busy         (grid_busy),
      .corrected    (grid_corrected),
      .uncorrectable(grid_error),
      .inj          (inj),
      .inj_done     (grid_inj_done)
  );

  klt_tone_weight u_weight (
      .clk     (clk),
      .en      (en),
      .range   (cfg.range),
      .strength(cfg.strength),
      .level   (level),
      .node    (node),
      .spatial (spatial),
      .log_gain(log_gain)
  );

  // Pick the emitted pair: the even row carried with its gain, or the odd
  // row read back from RAM 1 a whole row later
  always_ff @(posedge clk) begin
    if (skid_reset) begin
      back_valid[0] <= 1'b0;
    end else if (en) begin
      back_valid[0] <= valid[ROW_STAGE] && beat[ROW_STAGE].emit;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      back_flags[0] <= '{
          sof: beat[ROW_STAGE].sof,
          eol: beat[ROW_STAGE].eol,
          last: beat[ROW_STAGE].last
      };
      held_odd <= beat[ROW_STAGE].odd;
      held_pair[0] <= even_pair[ROW_STAGE];
      held_gain[0] <= log_gain;
    end
  end

  assign emit_pair = held_odd ? held_pair[0] : ram_read_data[1][PAIR_DATA_W-1:0];
  assign emit_gain = held_odd ? held_gain[0] : $signed(ram_read_data[1][TONE_WORD_W-1:PAIR_DATA_W]);

  always_ff @(posedge clk) begin
    if (en) begin
      held_pair[1] <= emit_pair;
      held_gain[1] <= emit_gain;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      back_valid[BACK_STAGES:1] <= '0;
    end else if (en) begin
      back_valid[BACK_STAGES:1] <= back_valid[BACK_STAGES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      back_flags[BACK_STAGES:1] <= back_flags[BACK_STAGES-1:0];
    end
  end

  // Multiply by the gain, then compress to 14 bits
  klt_tone_apply u_apply (
      .clk     (clk),
      .en      (en),
      .log_gain(held_gain[1]),
      .pixel   (held_pair[1]),
      .scaled  (scaled)
  );

  for (genvar lane = 0; lane < 2; lane++) begin : g_compress
    klt_pwl #(
        .IN_W      (LIN_W),
        .OUT_W     (PIX_W),
        .SLOPE_W   (PWL_SLOPE_W),
        .SLOPE_FRAC(CMP_SLOPE_FRAC)
    ) u_pwl (
        .clk   (clk),
        .en    (en),
        .x     (scaled[lane]),
        .knee_x(cfg.cmp_x),
        .knee_y(cfg.cmp_y),
        .slope (cfg.cmp_slope),
        .y     (pwl_data[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (skid_reset) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= back_valid[BACK_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out.sof  <= back_flags[BACK_STAGES].sof;
      out.eol  <= back_flags[BACK_STAGES].eol;
      out.data <= pwl_data;
      out_last <= back_flags[BACK_STAGES].last;
    end
  end

  assign out.valid = out_valid;

  // Count frames in flight for idle
  always_ff @(posedge clk) begin
    if (skid_reset) begin
      frames <= '0;
    end else begin
      frames <= frames + 2'(frame_start) - 2'(out_valid && out.ready && out_last);
    end
  end

  assign frame.idle = (frames == '0) && !skid_valid && !grid_busy;

  // Merge the line buffer and grid reports
  assign inj_done = lines_inj_done || grid_inj_done;
  assign corrected_sum = (CORR_W + 1)'(lines_corrected) + (CORR_W + 1)'(grid_corrected);
  assign fault.corrected = corrected_sum[CORR_W] ? '1 : corrected_sum[CORR_W-1:0];

  always_comb begin
    fault.fault = '0;
    fault.fault[FLT_ECC_DATA] = lines_error || grid_error;
  end

endmodule
