// Lens shading and white balance

module klt_shading
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  shading_cfg_t     cfg,
           klt_frame_if.unit frame,
           klt_tbl_if.slave  tbl,
           klt_pix_if.snk    in,
           klt_pix_if.src    out,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned WORD_ADDR_W = 10;
  localparam int unsigned IN_W = 2 * LIN_W + 2;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned GX_W = 5;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned OFFSET_HALF_W = OFFSET_W / 2;
  localparam int unsigned FRACTION_PART_W = OFFSET_HALF_W + FRAC_W;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned MIX_W = SHD_GAIN_W + 2 + FRAC_W;
  localparam int unsigned HALF_W = LIN_W / 2;
  localparam int unsigned PART_W = HALF_W + GAIN_W;
  localparam int unsigned SCALE_W = LIN_W + GAIN_W + 1;
  localparam logic [GX_W-1:0] LAST_CELL = GX_W'(31);
  localparam logic [SHD_GAIN_W-1:0] UNITY = SHD_GAIN_W'(4096);

  typedef logic [SHD_GAIN_W-1:0] gain_t;

  typedef struct packed {
    logic sof;
    logic eol;
    logic last;
  } flags_t;

  typedef enum logic {
    IDLE,
    LIVE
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
  logic started;
  logic take;
  logic row_start;
  logic [PAIR_W-1:0] column;
  logic [PAIR_W-1:0] last_column;
  logic [HEIGHT_W-1:0] row;
  logic [1:0][GX_W-1:0] gx;
  logic [1:0][OFFSET_W-1:0] ox;
  logic [1:0][OFFSET_W:0] ox_pair;

  // Row-gain engines
  logic [1:0] engine_start;
  logic [1:0] engine_swap;
  logic [1:0] engine_next;
  logic [1:0] engine_read;
  logic [1:0][WORD_ADDR_W-1:0] engine_word;
  logic [1:0][1:0][2*SHD_GAIN_W-1:0] engine_data;
  logic [1:0] engine_busy;
  logic [1:0] engine_ready;
  logic [1:0][1:0][SHD_GRID-1:0][SHD_GAIN_W-1:0] row_gains;
  logic [CORR_W-1:0] grid_corrected;
  logic grid_error;

  // Pixel stages
  logic [6:0] valid;
  flags_t [6:0] flags;
  logic [2:0] row_odd;
  logic [6:0][1:0][LIN_W-1:0] pixel;
  logic [1:0][GX_W-1:0] s1_gx;
  logic [1:0][FRACTION_PART_W-1:0] s1_fraction_low;
  logic [1:0][FRACTION_PART_W-1:0] s1_fraction_high;
  logic [1:0][FRAC_W-1:0] s2_fx;
  gain_t [1:0] s2_left;
  logic signed [SHD_GAIN_W:0] s2_difference[2];
  logic signed [MIX_W-1:0] s3_mix[2];
  gain_t [1:0] s3_left;
  gain_t [1:0] s4_shade;
  logic [1:0][WB_GAIN_W-1:0] s4_wb_gain;
  logic [1:0][SHD_GAIN_W+WB_GAIN_W-1:0] s5_gain;
  logic [1:0][GAIN_W-1:0] s6_gain;
  logic [1:0][PART_W-1:0] s7_low;
  logic [1:0][PART_W-1:0] s7_high;

  // Output
  logic out_valid;
  logic out_last;
  logic [1:0] frames;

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

  // Hold each row until its row gains are ready
  assign last_column = PAIR_W'(geom.width[WIDTH_W-1:1] - 1'b1);
  assign row_start = (state == IDLE) || (column == '0);

  always_comb begin
    take = 1'b0;
    skid_ready = 1'b0;
    engine_start = '0;
    if (state == IDLE) begin
      if (skid_valid && skid_sof) begin
        engine_start = {2{!started && tbl.table_ready}};
        take = en && started && engine_ready[0];
      end
      skid_ready = take || (en && skid_valid && !skid_sof);
    end else begin
      take = en && skid_valid && (column != '0 || engine_ready[row[0]]);
      skid_ready = take;
    end
  end

  always_comb begin
    logic parity;
    parity = (state == IDLE) ? 1'b0 : row[0];
    engine_swap = '0;
    engine_next = '0;
    if (take && row_start) begin
      engine_swap[parity] = 1'b1;
      engine_next[parity] = ((state == IDLE ? HEIGHT_W'(0) : row) + HEIGHT_W'(2) < geom.height);
    end
  end

  // Count columns, rows and grid cells per lane. Lane 1 starts a row at
  // offset 1 of cell 0, which needs a cell width of 2 or more.
  for (genvar lane = 0; lane < 2; lane++) begin : g_pair_step
    assign ox_pair[lane] = {1'b0, ox[lane]} + (OFFSET_W + 1)'(2);
  end

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      state   <= IDLE;
      started <= 1'b0;
      column  <= '0;
      row     <= '0;
      gx      <= '0;
      ox      <= {OFFSET_W'(1), OFFSET_W'(0)};
    end else begin
      if (engine_start[0]) started <= 1'b1;
      if (take) begin
        if (column == last_column) begin
          column <= '0;
          gx <= '0;
          ox <= {OFFSET_W'(1), OFFSET_W'(0)};
          row <= row + 1'b1;
          if (row + 1'b1 == geom.height) begin
            state   <= IDLE;
            started <= 1'b0;
          end
        end else begin
          column <= column + 1'b1;
          for (int lane = 0; lane < 2; lane++) begin
            if (ox_pair[lane] >= {5'b0, cfg.cell_w} && gx[lane] != LAST_CELL) begin
              gx[lane] <= gx[lane] + 1'b1;
              ox[lane] <= OFFSET_W'(ox_pair[lane] - {5'b0, cfg.cell_w});
            end else begin
              ox[lane] <= OFFSET_W'(ox_pair[lane]);
            end
          end
        end
        if (state == IDLE) begin
          state <= LIVE;
          row   <= '0;
        end
      end
    end
  end

  // Prepare row gains for both row parities
  klt_shading_grid #(
      .WORD_ADDR_W(WORD_ADDR_W)
  ) u_grid (
      .clk          (clk),
      .rst          (rst),
      .bayer        (geom.bayer),
      .engine_busy  (|engine_busy || |engine_start),
      .tbl          (tbl),
      .read_en      (engine_read),
      .read_word    (engine_word),
      .read_data    (engine_data),
      .corrected    (grid_corrected),
      .uncorrectable(grid_error),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  for (genvar parity = 0; parity < 2; parity++) begin : g_engine
    klt_shading_rows #(
        .PARITY     (1'(parity)),
        .WORD_ADDR_W(WORD_ADDR_W)
    ) u_rows (
        .clk        (clk),
        .rst        (skid_reset),
        .cell_h     (cfg.cell_h),
        .step_y     (cfg.step_y),
        .frame_start(engine_start[parity]),
        .swap       (engine_swap[parity]),
        .next       (engine_next[parity]),
        .read_en    (engine_read[parity]),
        .read_word  (engine_word[parity]),
        .read_data  (engine_data[parity]),
        .busy       (engine_busy[parity]),
        .ready      (engine_ready[parity]),
        .gains      (row_gains[parity])
    );
  end

  // Stage valid bits
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      valid <= '0;
    end else if (en) begin
      valid <= {valid[5:0], take};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      flags[0].sof <= (state == IDLE);
      flags[0].eol <= (column == last_column);
      flags[0].last <= (column == last_column) && (row + 1'b1 == geom.height) && (state != IDLE);
      row_odd[0] <= (state == IDLE) ? 1'b0 : row[0];
      pixel[0] <= skid_data;
      s1_gx <= gx;
      for (int stage = 1; stage < 7; stage++) begin
        flags[stage] <= flags[stage-1];
      end
      for (int stage = 1; stage < 3; stage++) begin
        row_odd[stage] <= row_odd[stage-1];
      end
      for (int stage = 1; stage < 7; stage++) begin
        pixel[stage] <= pixel[stage-1];
      end
    end
  end

  // Start the column fractions as two partial products of the offset halves
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        s1_fraction_low[lane] <= FRACTION_PART_W'(ox[lane][OFFSET_HALF_W-1:0]) *
            FRACTION_PART_W'(cfg.step_x);
        s1_fraction_high[lane] <= FRACTION_PART_W'(ox[lane][OFFSET_W-1:OFFSET_HALF_W]) *
            FRACTION_PART_W'(cfg.step_x);
      end
    end
  end

  // Fetch row gains, their difference and the column fraction. The row
  // parity selects last, so that it drives only the final mux of each bit.
  always_ff @(posedge clk) begin
    logic [OFFSET_W+FRAC_W-1:0] fraction;
    gain_t [1:0] left_of;
    gain_t [1:0] right_of;
    gain_t left;
    gain_t right;
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        fraction = (OFFSET_W + FRAC_W)'(s1_fraction_low[lane]) +
            ((OFFSET_W + FRAC_W)'(s1_fraction_high[lane]) << OFFSET_HALF_W);
        for (int parity = 0; parity < 2; parity++) begin
          left_of[parity]  = row_gains[parity][lane][s1_gx[lane]];
          right_of[parity] = row_gains[parity][lane][{1'b0, s1_gx[lane]}+1'b1];
        end
        left  = left_of[row_odd[0]];
        right = right_of[row_odd[0]];
        s2_fx[lane] <= (fraction[OFFSET_W+FRAC_W-1:FRAC_W] != '0) ? '1 : fraction[FRAC_W-1:0];
        s2_left[lane] <= left;
        s2_difference[lane] <= $signed({1'b0, right}) - $signed({1'b0, left});
      end
    end
  end

  // Interpolate along the row
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        s3_mix[lane]  <= s2_difference[lane] * $signed({1'b0, s2_fx[lane]});
        s3_left[lane] <= s2_left[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    logic signed [MIX_W-1:0] rounded;
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        rounded = (s3_mix[lane] + MIX_W'(32768)) >>> FRAC_W;
        s4_shade[lane] <= cfg.enable ? gain_t'(rounded + $signed(
            {{(MIX_W - SHD_GAIN_W) {1'b0}}, s3_left[lane]}
        )) : UNITY;
      end
    end
  end

  // Select the white-balance gain
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        s4_wb_gain[lane] <= cfg.wb_gain[cfa_at(geom.bayer, row_odd[2], lane[0])];
      end
    end
  end

  // Combine with the white-balance gain of the site
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        s5_gain[lane] <= s4_shade[lane] * s4_wb_gain[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [SHD_GAIN_W+WB_GAIN_W:0] rounded;
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        rounded = ({1'b0, s5_gain[lane]} + (SHD_GAIN_W + WB_GAIN_W + 1)'(1 << (WB_GAIN_FRAC - 1)))
            >> WB_GAIN_FRAC;
        s6_gain[lane] <= (rounded > (SHD_GAIN_W + WB_GAIN_W + 1)'(65535)) ? '1 : GAIN_W'(rounded);
      end
    end
  end

  // Scale the sample in two half products
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        s7_low[lane]  <= pixel[5][lane][HALF_W-1:0] * s6_gain[lane];
        s7_high[lane] <= pixel[5][lane][LIN_W-1:HALF_W] * s6_gain[lane];
      end
    end
  end

  // Saturate the scaled sample into the output stage
  always_ff @(posedge clk) begin
    logic [SCALE_W-1:0] sum;
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        sum = ({{(SCALE_W - PART_W) {1'b0}}, s7_low[lane]} + ({{(SCALE_W - PART_W) {1'b0}}, s7_high[lane]} << HALF_W)
               + SCALE_W'(1 << (SHD_GAIN_FRAC - 1))) >> SHD_GAIN_FRAC;
        out.data[lane] <= (sum > SCALE_W'(20'hFFFFF)) ? '1 : LIN_W'(sum);
      end
      out.sof  <= flags[6].sof;
      out.eol  <= flags[6].eol;
      out_last <= flags[6].last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= valid[6];
    end
  end

  assign out.valid = out_valid;

  // Count frames in flight for idle
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      frames <= '0;
    end else begin
      frames <= frames + 2'(take && state == IDLE) - 2'(out_valid && out.ready && out_last);
    end
  end

  assign frame.idle = (frames == '0) && !skid_valid;

  // Report grid errors
  assign fault.corrected = grid_corrected;

  always_comb begin
    fault.fault = '0;
    fault.fault[FLT_ECC_CONFIG] = grid_error;
  end

endmodule
