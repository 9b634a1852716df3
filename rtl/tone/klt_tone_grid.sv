// Tone grid store and swap

module klt_tone_grid
  import klt_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst,
    input  logic                                                en,
    input  logic                                                flush,
    input  geom_cfg_t                                           geom,
    input  tone_cfg_t                                           cfg,
           klt_tone_if.unit                                     seq,
    input  logic                                                frame_start,
    input  logic                                                look_valid,
    input  logic            [    PAIR_W-1:0]                    look_col,
    input  logic            [  HEIGHT_W-2:0]                    look_row,
    output tone_node_t      [           3:0]                    node,
    output logic            [           3:0][TONE_WEIGHT_W-1:0] spatial,
    input  logic                                                stat_valid,
    input  logic            [    PAIR_W-1:0]                    stat_col,
    input  logic            [  HEIGHT_W-2:0]                    stat_row,
    input  logic            [TONE_LOG_W-1:0]                    stat_level,
    output logic                                                busy,
    output logic            [    CORR_W-1:0]                    corrected,
    output logic                                                uncorrectable,
    input  inj_req_t                                            inj,
    output logic                                                inj_done
);

  localparam int unsigned COL_W = $clog2(TONE_ZONES_X);
  localparam int unsigned ROW_W = $clog2(TONE_ZONES_Y);
  localparam int unsigned COUNT_W = COL_W + 1;
  localparam int unsigned CODE_W = TONE_WORD_W + RAM_CHECK_W;
  localparam int unsigned BANKS = 2;
  localparam int unsigned CENTRE_W = 16;

  // Limit the zone counts and derive the grid geometry
  logic [COUNT_W-1:0] zone_cols;
  logic [COUNT_W-1:0] zone_rows;
  logic [COL_W-1:0] last_zone_col;
  logic [ROW_W-1:0] last_zone_row;
  logic [PAIR_W-1:0] quad_cols;
  logic [PAIR_W-1:0] quad_rows;
  logic [PAIR_W-1:0] last_col;
  logic [HEIGHT_W-2:0] last_row;
  logic [CENTRE_W-1:0] last_cx;
  logic [CENTRE_W-1:0] last_cy;

  always_comb begin
    if (cfg.zone_cols == '0) begin
      zone_cols = COUNT_W'(1);
    end else if (cfg.zone_cols > COUNT_W'(TONE_ZONES_X)) begin
      zone_cols = COUNT_W'(TONE_ZONES_X);
    end else begin
      zone_cols = cfg.zone_cols;
    end
    if (cfg.zone_rows == '0) begin
      zone_rows = COUNT_W'(1);
    end else if (cfg.zone_rows > 5'(TONE_ZONES_Y)) begin
      zone_rows = COUNT_W'(TONE_ZONES_Y);
    end else begin
      zone_rows = COUNT_W'(cfg.zone_rows);
    end
  end

  assign quad_cols = PAIR_W'(geom.width >> 1);
  assign quad_rows = PAIR_W'(geom.height >> 1);

  always_ff @(posedge clk) begin
    last_zone_col <= COL_W'(zone_cols - 1'b1);
    last_zone_row <= ROW_W'(zone_rows - 1'b1);
    last_col <= quad_cols - 1'b1;
    last_row <= (HEIGHT_W - 1)'(quad_rows - 1'b1);
    last_cx <= CENTRE_W'(COL_W'(zone_cols - 1'b1)) * CENTRE_W'(cfg.zone_w) + CENTRE_W'(quad_cols);
    last_cy <= CENTRE_W'(ROW_W'(zone_rows - 1'b1)) * CENTRE_W'(cfg.zone_h) + CENTRE_W'(quad_rows);
  end

  // Watch the zone grid for a change
  typedef struct packed {
    logic [WIDTH_W-1:0]  width;
    logic [HEIGHT_W-1:0] height;
    logic [COUNT_W-1:0]  cols;
    logic [COUNT_W-1:0]  rows;
    logic [7:0]          zone_w;
    logic [7:0]          zone_h;
  } zone_grid_t;

  zone_grid_t zone_grid;
  zone_grid_t zone_grid_seen;
  logic       zone_change;

  assign zone_grid = '{
          width: geom.width,
          height: geom.height,
          cols: zone_cols,
          rows: zone_rows,
          zone_w: cfg.zone_w,
          zone_h: cfg.zone_h
      };

  always_ff @(posedge clk) begin
    zone_grid_seen <= zone_grid;
  end

  assign zone_change = !rst && zone_grid != zone_grid_seen;

  // Sum the zones of the current zone row
  logic                                    row_ready;
  logic [       ROW_W-1:0]                 ready_row;
  logic                                    ready_last;
  logic [TONE_ZONES_X-1:0][TONE_SUM_W-1:0] shadow;
  logic                                    zones_busy;

  klt_tone_zones u_zones (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .en           (en),
      .frame_start  (frame_start),
      .stat_valid   (stat_valid),
      .stat_col     (stat_col),
      .stat_row     (stat_row),
      .stat_level   (stat_level),
      .last_zone_col(last_zone_col),
      .last_zone_row(last_zone_row),
      .zone_w       (cfg.zone_w),
      .zone_h       (cfg.zone_h),
      .last_col     (last_col),
      .last_row     (last_row),
      .row_ready    (row_ready),
      .ready_row    (ready_row),
      .ready_last   (ready_last),
      .shadow       (shadow),
      .busy         (zones_busy)
  );

  // Build each zone row into the next bank
  logic                              grid_valid;
  logic                              prev_read;
  logic       [TONE_NODE_ADDR_W-1:0] prev_addr;
  logic                              prev_return;
  tone_node_t                        read_node;
  logic                              build_write;
  logic       [TONE_NODE_ADDR_W-1:0] build_addr;
  tone_node_t                        build_node;
  logic                              build_last;
  logic                              build_busy;

  klt_tone_build u_build (
      .clk           (clk),
      .rst           (rst),
      .flush         (flush),
      .row_ready     (row_ready),
      .ready_row     (ready_row),
      .ready_last    (ready_last),
      .shadow        (shadow),
      .last_zone_col (last_zone_col),
      .last_zone_row (last_zone_row),
      .recip_mantissa(cfg.recip_mantissa),
      .recip_shift   (cfg.recip_shift),
      .curve         (cfg.curve),
      .boost         (cfg.boost),
      .cut           (cfg.cut),
      .alpha         (cfg.alpha),
      .prev_valid    (grid_valid),
      .prev_read     (prev_read),
      .prev_addr     (prev_addr),
      .prev_return   (prev_return),
      .prev_node     (read_node),
      .write_valid   (build_write),
      .write_addr    (build_addr),
      .write_node    (build_node),
      .write_last    (build_last),
      .busy          (build_busy)
  );

  // Look up nodes for the pixel path
  logic [           ROW_W-1:0] grid_row;
  logic                        load_start;
  logic                        cache_req;
  logic [TONE_NODE_ADDR_W-1:0] cache_addr;
  logic                        cache_grant;
  logic                        cache_busy;

  klt_tone_cache u_cache (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .en           (en),
      .grid_valid   (grid_valid),
      .load_start   (load_start),
      .load_stop    (seq.grant),
      .zone_cols    (zone_cols),
      .zone_rows    (zone_rows),
      .last_zone_col(last_zone_col),
      .last_zone_row(last_zone_row),
      .built_row    (grid_row),
      .zone_w       (cfg.zone_w),
      .zone_h       (cfg.zone_h),
      .last_cx      (last_cx),
      .last_cy      (last_cy),
      .step_x       (cfg.step_x),
      .step_x_last  (cfg.step_x_last),
      .step_y       (cfg.step_y),
      .step_y_last  (cfg.step_y_last),
      .look_valid   (look_valid),
      .look_col     (look_col),
      .look_row     (look_row),
      .node         (node),
      .spatial      (spatial),
      .read_req     (cache_req),
      .read_addr    (cache_addr),
      .read_grant   (cache_grant),
      .read_node    (read_node),
      .busy         (cache_busy)
  );

  // Read the bank in use, the builder first
  logic                        use_bank;
  logic                        read_en;
  logic [TONE_NODE_ADDR_W-1:0] read_addr;
  logic                        read_valid;
  logic                        read_builder;
  logic                        read_bank;

  assign cache_grant = cache_req && !prev_read;
  assign read_en     = prev_read || cache_req;
  assign read_addr   = prev_read ? prev_addr : cache_addr;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_builder <= prev_read;
      read_bank    <= use_bank;
    end
  end

  // Encode the node and flip it on request
  logic                               pass_bank;
  logic [TONE_WORD_W-1:0]             write_word;
  logic [     CODE_W-1:0]             write_code;
  logic [      BANKS-1:0][CODE_W-1:0] flip;
  logic [      BANKS-1:0]             flip_done;

  assign write_word = TONE_WORD_W'({build_node.gain, build_node.level});

  klt_secded_enc #(
      .DATA_W (TONE_WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_enc (
      .data(write_word),
      .code(write_code)
  );

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_GRID_BANK0)
  ) u_inj_bank0 (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(build_write && pass_bank == 1'b0),
      .mask (flip[0]),
      .done (flip_done[0])
  );

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_GRID_BANK1)
  ) u_inj_bank1 (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(build_write && pass_bank == 1'b1),
      .mask (flip[1]),
      .done (flip_done[1])
  );

  assign inj_done = |flip_done;

  // Register the write
  logic                        store_valid;
  logic                        store_bank;
  logic                        store_last;
  logic [TONE_NODE_ADDR_W-1:0] store_addr;
  logic [          CODE_W-1:0] store_code;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      store_valid <= 1'b0;
    end else begin
      store_valid <= build_write;
    end
  end

  always_ff @(posedge clk) begin
    if (build_write) begin
      store_bank <= pass_bank;
      store_last <= build_last;
      store_addr <= build_addr;
      store_code <= write_code ^ flip[pass_bank];
    end
  end

  // Keep the two banks
  logic [BANKS-1:0][CODE_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = store_valid && store_bank == 1'(bank);
    assign bank_read  = read_en && use_bank == 1'(bank);

    klt_ram_sp #(
        .DEPTH(TONE_NODES),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? store_addr : read_addr),
        .wdata(store_code),
        .rdata(bank_rdata[bank])
    );
  end

  // Decode the read
  logic [TONE_WORD_W-1:0] read_word;
  logic                   read_fixed;
  logic                   read_broken;

  klt_secded_dec #(
      .DATA_W (TONE_WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_dec (
      .code         (bank_rdata[read_bank]),
      .data         (read_word),
      .corrected    (read_fixed),
      .uncorrectable(read_broken)
  );

  logic read_error;
  logic report_fixed;
  logic report_broken;

  assign read_node.level = read_word[TONE_LOG_W-1:0];
  assign read_node.gain = read_word[TONE_LOG_W+TONE_GAIN_W-1:TONE_LOG_W];
  assign prev_return = read_valid && read_builder;
  assign read_error = read_valid && read_broken;

  // Report the decoder result from flops, because the decoder output comes
  // too late in the cycle for the fault collector and the register block
  // behind it. The grid itself goes invalid a cycle before the report.
  always_ff @(posedge clk) begin
    if (rst) begin
      report_fixed  <= 1'b0;
      report_broken <= 1'b0;
    end else begin
      report_fixed  <= read_valid && read_fixed;
      report_broken <= read_error;
    end
  end

  assign corrected = CORR_W'(report_fixed);
  assign uncorrectable = report_broken;

  logic unused_word;
  assign unused_word = ^read_word[TONE_WORD_W-1:TONE_LOG_W+TONE_GAIN_W];

  // Track the pass, the eligible grid and the grid in use
  logic                         spoil;
  logic                         build_cut;
  logic                         discard;
  logic                         start_seen;
  logic                         drop;
  logic                         pass_start;
  logic                         pass_done;
  logic                         pass_active;
  logic                         pass_clean;
  logic [TONE_GRID_FRAME_W-1:0] pass_frame;
  logic [TONE_GRID_FRAME_W-1:0] grant_frame;
  logic                         eligible;
  logic                         eligible_bank;
  logic [TONE_GRID_FRAME_W-1:0] eligible_frame;
  logic [            ROW_W-1:0] eligible_row;
  logic [TONE_GRID_FRAME_W-1:0] grid_frame;
  logic                         swap;
  logic                         grant_seen;

  // A start drops the grid in use at the next grant. While a frame or test
  // sequence is in flight it leaves that pass alone, also once the pass is
  // eligible and the frame still drains behind the unit, so the pass swaps in
  // at that grant. With nothing in flight it discards an eligible pass at
  // once. Test edges and a zone-grid change act at once.
  assign spoil      = seq.test_start || seq.test_end || zone_change;
  assign build_cut  = row_ready && build_busy;
  assign discard    = (seq.start && !seq.in_flight) || spoil;
  assign drop       = seq.grant && (seq.start || start_seen);
  assign pass_start = en && frame_start;
  assign pass_done  = store_valid && store_last;
  assign swap       = seq.grant && eligible && !discard;

  always_ff @(posedge clk) begin
    if (rst || seq.grant) begin
      start_seen <= 1'b0;
    end else if (seq.start) begin
      start_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      grid_valid  <= 1'b0;
      use_bank    <= 1'b0;
      grid_frame  <= '0;
      grid_row    <= '0;
      eligible    <= 1'b0;
      pass_active <= 1'b0;
      pass_clean  <= 1'b0;
    end else begin
      if (swap) begin
        grid_valid <= 1'b1;
        use_bank   <= eligible_bank;
        grid_frame <= eligible_frame;
        grid_row   <= eligible_row;
      end else if (drop) begin
        grid_valid <= 1'b0;
      end
      if (spoil || read_error) begin
        grid_valid <= 1'b0;
      end

      if (pass_done && pass_active && pass_clean && !flush && !spoil && !read_error) begin
        eligible       <= 1'b1;
        eligible_bank  <= pass_bank;
        eligible_frame <= pass_frame;
        eligible_row   <= store_addr[TONE_NODE_ADDR_W-1:COL_W];
      end else if (swap || discard || pass_start) begin
        eligible <= 1'b0;
      end

      if (pass_start) begin
        pass_active <= 1'b1;
        pass_clean  <= 1'b1;
      end else if (flush || pass_done) begin
        pass_active <= 1'b0;
      end
      // Drop a pass whose zone row came before the previous row was built,
      // because the rest of that row is never written. Only zones of fewer
      // than 4 quads a side can bring this.
      if (spoil || read_error || flush || build_cut) begin
        pass_clean <= 1'b0;
      end
    end
  end

  // Write the pass into the bank not in use
  always_ff @(posedge clk) begin
    if (seq.grant) begin
      grant_frame <= seq.frame_count[TONE_GRID_FRAME_W-1:0];
    end
    if (pass_start) begin
      pass_bank  <= !use_bank;
      pass_frame <= grant_frame;
    end
  end

  // Report the grid that maps the frame granted
  logic                         grant_valid;
  logic                         out_valid;
  logic [TONE_GRID_FRAME_W-1:0] out_frame;
  logic                         out_cancel;

  assign grant_valid = (swap || (grid_valid && !drop)) && !spoil && !read_error;

  // The shadow set loaded at a grant reaches the unit one cycle later, so a
  // zone-grid change seen then still cancels the grid of that grant.
  assign out_cancel  = grant_seen && spoil;

  always_ff @(posedge clk) begin
    if (rst) begin
      grant_seen <= 1'b0;
      out_valid  <= 1'b0;
      out_frame  <= '0;
    end else begin
      grant_seen <= seq.grant;
      if (seq.grant) begin
        out_valid <= grant_valid;
        out_frame <= !grant_valid ? '0 : (swap ? eligible_frame : grid_frame);
      end else if (out_cancel) begin
        out_valid <= 1'b0;
        out_frame <= '0;
      end
    end
  end

  assign seq.grid_valid = out_valid && !out_cancel;
  assign seq.grid_frame = out_cancel ? '0 : out_frame;

  // Load the first node rows once the grid of the grant is settled
  logic load_due;

  assign load_due = grant_seen && grid_valid && !spoil;
  assign load_start = load_due && !read_error;

  // Keep the decoder out of busy, because busy leaves the unit as frame.idle
  assign busy = zones_busy || build_busy || store_valid || cache_busy || load_due ||
      report_fixed || report_broken;

  logic unused_cfg;
  assign unused_cfg = ^{geom.bayer, cfg.strength, cfg.weight_r, cfg.weight_g, cfg.weight_b,
                        cfg.range, cfg.cmp_x, cfg.cmp_y, cfg.cmp_slope, seq.frame_count[31:24]};

endmodule
