// Decompanding, black level and defect correction

module klt_frontend
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  frontend_cfg_t    cfg,
           klt_frame_if.unit frame,
           klt_pix_if.snk    in,
           klt_pix_if.src    out,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned ROWS = 4;
  localparam int unsigned WORD_W = 2 * LIN_W;
  localparam int unsigned CODE_W = WORD_W + RAM_CHECK_W;
  localparam int unsigned IN_W = 2 * LIN_W + 2;
  localparam int unsigned NEIGHBOURS = 8;
  localparam int unsigned PWL_LATENCY = 5;

  typedef enum logic [1:0] {
    IDLE,
    LIVE,
    GENERATE
  } feed_state_e;

  typedef struct packed {
    logic gen;
    logic sof;
    logic first;
    logic last;
    logic row_odd;
  } slot_t;

  // Same-colour rows of one pair: index 0 is row y-2, 1 is y, 2 is y+2
  typedef logic [2:0][1:0][LIN_W-1:0] column_t;

  // Input skid
  logic skid_valid;
  logic skid_ready;
  logic skid_sof;
  logic skid_eol_unused;
  logic unused_bits;
  logic [1:0][LIN_W-1:0] skid_data;
  logic skid_reset;

  // Feed
  logic en;
  feed_state_e state;
  logic gap;
  logic issue;
  logic issue_last;
  logic [PAIR_W-1:0] column;
  logic [PAIR_W-1:0] last_column;
  logic [HEIGHT_W-1:0] row;
  logic gen_row;
  slot_t issue_slot;

  // Decompanding and black level
  logic [PWL_LATENCY-1:0] pwl_valids;
  slot_t [PWL_LATENCY-1:0] pwl_slots;
  logic pwl_valid;
  slot_t pwl_slot;
  logic [1:0][LIN_W-1:0] pwl_data;
  logic [PWL_LATENCY-1:0][1:0][LIN_W-1:0] linear_data;
  logic black_valid;
  slot_t black_slot;
  logic [1:0][LIN_W-1:0] black_data;

  // Line buffer
  logic lb_clear;
  logic lb_valid;
  logic lb_first;
  logic lb_last;
  logic [ROWS:0][WORD_W-1:0] lb_data;
  logic lb_corrected;
  logic lb_error;
  logic lb_write;
  logic [CODE_W-1:0] lb_inject;
  column_t lb_column;

  // Column window
  logic cur_valid;
  logic cur_first;
  logic cur_last;
  column_t cur;
  column_t prev;
  column_t left;
  column_t right;
  logic emit;
  logic [HEIGHT_W-1:0] out_row;

  // Defect correction
  logic win_valid;
  logic win_sof;
  logic win_eol;
  logic win_final;
  logic [1:0][LIN_W-1:0] win_centre;
  logic [1:0][NEIGHBOURS-1:0][LIN_W-1:0] win_near;
  logic range_valid;
  logic range_sof;
  logic range_eol;
  logic range_final;
  logic [1:0][LIN_W-1:0] range_centre;
  logic [1:0][1:0][LIN_W-1:0] range_high;
  logic [1:0][1:0][LIN_W-1:0] range_low;
  logic [1:0][LIN_W-1:0] fixed;

  // Output
  logic out_valid;
  logic out_final;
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

  // Rows y-1 and y+1 and the phase play no part in the correction
  assign unused_bits = ^{skid_eol_unused, geom.bayer, black_slot.row_odd, lb_data[1], lb_data[3]};

  // One enable for every stage
  assign en = !out_valid || out.ready;

  // Feed live rows, then two generated rows, with one gap after each row
  assign last_column = PAIR_W'(geom.width[WIDTH_W-1:1] - 1'b1);
  assign issue_last = (column == last_column);

  always_comb begin
    issue = 1'b0;
    skid_ready = 1'b0;
    if (en && !gap) begin
      case (state)
        IDLE: begin
          skid_ready = 1'b1;
          issue = skid_valid && skid_sof;
        end
        LIVE: begin
          skid_ready = 1'b1;
          issue = skid_valid;
        end
        default: begin
          issue = 1'b1;
        end
      endcase
    end
  end

  assign issue_slot.gen = (state == GENERATE);
  assign issue_slot.sof = (state == IDLE);
  assign issue_slot.first = (state == IDLE) || (column == '0);
  assign issue_slot.last = issue_last && (state != IDLE);
  assign issue_slot.row_odd = row[0];

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      state   <= IDLE;
      gap     <= 1'b0;
      column  <= '0;
      row     <= '0;
      gen_row <= 1'b0;
    end else if (en) begin
      gap <= issue && issue_slot.last;
      if (issue) begin
        column <= issue_slot.last ? '0 : (state == IDLE ? PAIR_W'(1) : column + 1'b1);
        case (state)
          IDLE: begin
            state <= LIVE;
            row   <= '0;
          end
          LIVE: begin
            if (issue_last) begin
              if (row + 1'b1 == geom.height) begin
                state   <= GENERATE;
                gen_row <= 1'b0;
              end
              row <= row + 1'b1;
            end
          end
          default: begin
            if (issue_last) begin
              gen_row <= 1'b1;
              if (gen_row) state <= IDLE;
            end
          end
        endcase
      end
    end
  end

  // Decompand both pixels
  for (genvar lane = 0; lane < 2; lane++) begin : g_decompand
    klt_pwl #(
        .IN_W      (RAW_W),
        .OUT_W     (LIN_W),
        .SLOPE_W   (PWL_SLOPE_W),
        .SLOPE_FRAC(DEC_SLOPE_FRAC)
    ) u_pwl (
        .clk   (clk),
        .en    (en),
        .x     (skid_data[lane][RAW_W-1:0]),
        .knee_x(cfg.dec_x),
        .knee_y(cfg.dec_y),
        .slope (cfg.dec_slope),
        .y     (pwl_data[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      pwl_valids <= '0;
    end else if (en) begin
      pwl_valids <= {pwl_valids[PWL_LATENCY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      pwl_slots <= {pwl_slots[PWL_LATENCY-2:0], issue_slot};
    end
  end

  // Carry linear samples beside the curve
  always_ff @(posedge clk) begin
    if (en) begin
      linear_data <= {linear_data[PWL_LATENCY-2:0], skid_data};
    end
  end

  assign pwl_valid = pwl_valids[PWL_LATENCY-1];
  assign pwl_slot  = pwl_slots[PWL_LATENCY-1];

  // Subtract the black level of the site, or take the linear sample
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      black_valid <= 1'b0;
    end else if (en) begin
      black_valid <= pwl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      black_slot <= pwl_slot;
      for (int lane = 0; lane < 2; lane++) begin
        if (cfg.linear_input) begin
          black_data[lane] <= linear_data[PWL_LATENCY-1][lane];
        end else if (pwl_data[lane] > cfg.black[{pwl_slot.row_odd, lane[0]}]) begin
          black_data[lane] <= pwl_data[lane] - cfg.black[{pwl_slot.row_odd, lane[0]}];
        end else begin
          black_data[lane] <= '0;
        end
      end
    end
  end

  // Store rows and form the vertical window. A clear keeps words in flight,
  // so a flush also resets the line buffer.
  assign lb_clear = frame.flush || (en && black_valid && black_slot.sof);

  // Flip an armed fault into the next live row word
  assign lb_write = en && black_valid && !black_slot.gen;

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_FRONTEND_ROW)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(lb_write),
      .mask (lb_inject),
      .done (inj_done)
  );

  klt_linebuf #(
      .K    (ROWS),
      .WIDTH(WORD_W),
      .DEPTH(MAX_PAIRS)
  ) u_linebuf (
      .clk          (clk),
      .rst          (skid_reset),
      .clear        (lb_clear),
      .en           (en),
      .in_valid     (black_valid),
      .in_first     (black_slot.first),
      .in_last      (black_slot.last),
      .in_gen       (black_slot.gen),
      .in_data      (black_data),
      .inject       (lb_inject),
      .out_valid    (lb_valid),
      .out_first    (lb_first),
      .out_last     (lb_last),
      .out_data     (lb_data),
      .corrected    (lb_corrected),
      .uncorrectable(lb_error)
  );

  assign lb_column[0] = lb_data[0];
  assign lb_column[1] = lb_data[2];
  assign lb_column[2] = lb_data[4];

  // Mirror columns at the row ends
  always_comb begin
    for (int r = 0; r < 3; r++) begin
      left[r][0]  = cur_first ? lb_column[r][0] : prev[r][0];
      left[r][1]  = cur_first ? cur[r][1] : prev[r][1];
      right[r][0] = cur_last ? cur[r][0] : lb_column[r][0];
      right[r][1] = cur_last ? prev[r][1] : lb_column[r][1];
    end
  end

  assign emit = lb_valid ? cur_valid : (cur_valid && cur_last);

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      cur_valid <= 1'b0;
      win_valid <= 1'b0;
      out_row   <= '0;
    end else if (en) begin
      win_valid <= emit;
      if (lb_valid) begin
        cur_valid <= 1'b1;
      end else if (emit) begin
        cur_valid <= 1'b0;
      end
      if (emit && cur_last) begin
        out_row <= (out_row + 1'b1 == geom.height) ? '0 : out_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      if (lb_valid) begin
        prev      <= cur;
        cur       <= lb_column;
        cur_first <= lb_first;
        cur_last  <= lb_last;
      end
      win_sof   <= cur_first && (out_row == '0);
      win_eol   <= cur_last;
      win_final <= cur_last && (out_row + 1'b1 == geom.height);
      for (int lane = 0; lane < 2; lane++) begin
        win_centre[lane]  <= cur[1][lane];
        win_near[lane][0] <= left[0][lane];
        win_near[lane][1] <= cur[0][lane];
        win_near[lane][2] <= right[0][lane];
        win_near[lane][3] <= left[1][lane];
        win_near[lane][4] <= right[1][lane];
        win_near[lane][5] <= left[2][lane];
        win_near[lane][6] <= cur[2][lane];
        win_near[lane][7] <= right[2][lane];
      end
    end
  end

  // Find the neighbour range
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      range_valid <= 1'b0;
    end else if (en) begin
      range_valid <= win_valid;
    end
  end

  // Reduce the eight neighbours to two candidates each way. The last level
  // of the tree is folded into the replacement test of the next stage.
  always_ff @(posedge clk) begin
    logic [NEIGHBOURS-1:0][LIN_W-1:0] high;
    logic [NEIGHBOURS-1:0][LIN_W-1:0] low;
    if (en) begin
      range_sof    <= win_sof;
      range_eol    <= win_eol;
      range_final  <= win_final;
      range_centre <= win_centre;
      for (int lane = 0; lane < 2; lane++) begin
        high = win_near[lane];
        low  = win_near[lane];
        for (int span = NEIGHBOURS / 2; span >= 2; span = span / 2) begin
          for (int n = 0; n < span; n++) begin
            high[n] = (high[n+span] > high[n]) ? high[n+span] : high[n];
            low[n]  = (low[n+span] < low[n]) ? low[n+span] : low[n];
          end
        end
        range_high[lane] <= high[1:0];
        range_low[lane]  <= low[1:0];
      end
    end
  end

  // Replace samples outside the range by more than the threshold. A sample
  // beyond the range clears the threshold against both candidates, so both
  // tests run beside the last compare.
  always_comb begin
    logic [LIN_W-1:0] centre;
    logic [LIN_W-1:0] high;
    logic [LIN_W-1:0] low;
    logic above;
    logic below;
    for (int lane = 0; lane < 2; lane++) begin
      centre = range_centre[lane];
      high = (range_high[lane][1] > range_high[lane][0]) ? range_high[lane][1] : range_high[lane][0];
      low = (range_low[lane][1] < range_low[lane][0]) ? range_low[lane][1] : range_low[lane][0];
      above = 1'b1;
      below = 1'b1;
      for (int candidate = 0; candidate < 2; candidate++) begin
        above &= centre > range_high[lane][candidate] &&
            centre - range_high[lane][candidate] > cfg.dpc_threshold;
        below &= centre < range_low[lane][candidate] &&
            range_low[lane][candidate] - centre > cfg.dpc_threshold;
      end
      fixed[lane] = centre;
      if (cfg.dpc_enable) begin
        if (above) begin
          fixed[lane] = high;
        end else if (below) begin
          fixed[lane] = low;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= range_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out.sof   <= range_sof;
      out.eol   <= range_eol;
      out.data  <= fixed;
      out_final <= range_final;
    end
  end

  assign out.valid = out_valid;

  // Track the frame for idle
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      frames <= '0;
    end else begin
      frames <= frames + 2'(issue && state == IDLE) - 2'(out_valid && out.ready && out_final);
    end
  end

  assign frame.idle = (frames == '0) && !skid_valid;

  // Report line-buffer errors
  assign fault.corrected = CORR_W'(lb_corrected);

  always_comb begin
    fault.fault = '0;
    fault.fault[FLT_ECC_DATA] = lb_error;
  end

endmodule
