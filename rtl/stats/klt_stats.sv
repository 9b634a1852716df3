// Statistics unit

module klt_stats
  import klt_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
    input  geom_cfg_t         geom,
    input  stats_cfg_t        cfg,
           klt_frame_if.unit  frame,
           klt_pix_if.mon     in,
    input  logic              frame_done,
           klt_stats_if.stats rd,
    input  inj_req_t          inj,
    output logic              inj_done,
           klt_fault_if.src   fault
);

  localparam int unsigned LANES = 2;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned ZONE_W = $clog2(STATS_ZONES_X);
  localparam int unsigned ZONE_ADDR_W = $clog2(STATS_ZONES);
  localparam int unsigned HIST_WORD_W = $clog2(STATS_BINS / 4);
  localparam int unsigned SIZE_W = 8;
  localparam int unsigned INDEX_W = ZONE_W + 1;
  localparam logic [INDEX_W-1:0] COLUMN_LIMIT = INDEX_W'(STATS_ZONES_X);
  localparam logic [INDEX_W-1:0] ROW_LIMIT = INDEX_W'(STATS_ZONES_Y);

  typedef enum logic [2:0] {
    FRAME_IDLE,
    FRAME_RUN,
    FRAME_DRAIN,
    FRAME_MOVE,
    FRAME_DONE
  } frame_state_e;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_FILLING,
    BANK_COMPLETE,
    BANK_SHOWN
  } bank_state_e;

  // Zone index, saturating at its limit, and offset inside the zone
  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [SIZE_W-1:0]  offset;
  } place_t;

  function automatic place_t step_place(place_t place, logic [SIZE_W-1:0] size,
                                        logic [INDEX_W-1:0] limit);
    place_t next;
    if ((SIZE_W + 1)'(place.offset) + 1'b1 < (SIZE_W + 1)'(size)) begin
      next.index  = place.index;
      next.offset = place.offset + 1'b1;
    end else begin
      next.index  = (place.index >= limit) ? limit : place.index + 1'b1;
      next.offset = '0;
    end
    return next;
  endfunction

  frame_state_e                                      state;
  bank_state_e                                       bank_state  [BANKS];
  logic                                              fill_bank;
  logic                                              fill_free;
  logic                                              newest_bank;
  logic                                              shown_bank;
  logic         [LANES-1:0][CHANNELS-1:0][PIX_W-1:0] in_rgb;
  logic                                              transfer;
  logic                                              accept;
  logic                                              start;

  assign in_rgb = in.data;
  assign transfer = in.valid && in.ready;
  assign fill_free = bank_state[fill_bank] == BANK_FREE;
  assign start = transfer && in.sof && state == FRAME_IDLE && fill_free;
  assign accept = start || (transfer && state == FRAME_RUN);

  // Place the pair in the zone grid
  logic   [HEIGHT_W-1:0]             row_count;
  place_t                            row_place;
  place_t                            column_place;
  logic   [HEIGHT_W-1:0]             pair_row;
  place_t                            pair_row_place;
  place_t [   LANES-1:0]             lane_place;
  place_t                            next_column;
  logic                              zone_on;
  logic                              row_in;
  logic                              last_pair;
  logic                              row_done;
  logic   [   LANES-1:0]             lane_hit;
  logic   [   LANES-1:0][ZONE_W-1:0] lane_zone;

  assign zone_on = cfg.zone_w != '0 && cfg.zone_h != '0;

  always_comb begin
    pair_row = in.sof ? '0 : row_count;
    pair_row_place = in.sof ? '0 : row_place;
    lane_place[0] = in.sof ? '0 : column_place;
    lane_place[1] = step_place(lane_place[0], cfg.zone_w, COLUMN_LIMIT);
    next_column = step_place(lane_place[1], cfg.zone_w, COLUMN_LIMIT);
    row_in = zone_on && pair_row_place.index < ROW_LIMIT;
    last_pair = in.eol && pair_row == geom.height - 1'b1;
    row_done       = in.eol && row_in &&
        (last_pair || (SIZE_W + 1)'(pair_row_place.offset) + 1'b1 >= (SIZE_W + 1)'(cfg.zone_h));
    for (int lane = 0; lane < LANES; lane++) begin
      lane_hit[lane]  = row_in && lane_place[lane].index < COLUMN_LIMIT;
      lane_zone[lane] = lane_place[lane].index[ZONE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      row_count    <= '0;
      row_place    <= '0;
      column_place <= '0;
    end else if (accept) begin
      if (in.eol) begin
        row_count    <= pair_row + 1'b1;
        row_place    <= step_place(pair_row_place, cfg.zone_h, ROW_LIMIT);
        column_place <= '0;
      end else begin
        row_count    <= pair_row;
        row_place    <= pair_row_place;
        column_place <= next_column;
      end
    end
  end

  // Register the pair
  logic                                      valid1;
  logic [LANES-1:0][CHANNELS-1:0][PIX_W-1:0] rgb1;
  logic [LANES-1:0]                          hit1;
  logic [LANES-1:0][  ZONE_W-1:0]            zone1;
  logic                                      row_done1;
  logic                                      start1;

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      valid1 <= 1'b0;
      start1 <= 1'b0;
    end else begin
      valid1 <= accept;
      start1 <= start;
    end
  end

  always_ff @(posedge clk) begin
    rgb1      <= in_rgb;
    hit1      <= lane_hit;
    zone1     <= lane_zone;
    row_done1 <= row_done;
  end

  // Track the frame
  // The histogram moves into its RAM bank once the counting has drained and no
  // bank holds the RAM, and the bank is complete when the move and the zone
  // rows are both done.
  logic hist_busy;
  logic hist_free;
  logic move;
  logic zone_complete;

  assign move = !frame.flush && state == FRAME_DRAIN && !valid1 && !start1 && !hist_busy &&
      hist_free;

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      state <= FRAME_IDLE;
    end else begin
      case (state)
        FRAME_IDLE: begin
          if (start) begin
            state <= last_pair ? FRAME_DRAIN : FRAME_RUN;
          end
        end
        FRAME_RUN: begin
          if (accept && last_pair) begin
            state <= FRAME_DRAIN;
          end
        end
        FRAME_DRAIN: begin
          if (move) begin
            state <= FRAME_MOVE;
          end
        end
        FRAME_MOVE: begin
          if (!hist_busy && zone_complete) begin
            state <= FRAME_DONE;
          end
        end
        default: begin
          state <= FRAME_IDLE;
        end
      endcase
    end
  end

  // Step the banks
  // A bank is shown only after the sequencer has ended its frame normally, so a
  // flush can still discard a complete bank. The older of two banks in one state
  // goes first. A shown bank is never touched by a flush.
  logic             complete;
  logic             release_bank;
  logic             confirm;
  logic             confirm_bank;
  logic [BANKS-1:0] discard;

  assign complete = !frame.flush && state == FRAME_MOVE && !hist_busy && zone_complete;
  assign release_bank = rd.release_bank && rd.bank_valid;

  always_comb begin
    confirm = frame_done && (bank_state[0] == BANK_COMPLETE || bank_state[1] == BANK_COMPLETE);
    if (bank_state[0] == BANK_COMPLETE && bank_state[1] == BANK_COMPLETE) begin
      confirm_bank = !newest_bank;
    end else begin
      confirm_bank = bank_state[1] == BANK_COMPLETE;
    end

    if (bank_state[0] == BANK_SHOWN && bank_state[1] == BANK_SHOWN) begin
      shown_bank = !newest_bank;
    end else begin
      shown_bank = bank_state[1] == BANK_SHOWN;
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      discard[bank] = frame.flush &&
          (bank_state[bank] == BANK_FILLING || bank_state[bank] == BANK_COMPLETE) &&
          !(confirm && confirm_bank == 1'(bank));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_bank   <= 1'b0;
      newest_bank <= 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_state[bank] <= BANK_FREE;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (discard[bank]) begin
          bank_state[bank] <= BANK_FREE;
        end else if (release_bank && shown_bank == 1'(bank)) begin
          bank_state[bank] <= BANK_FREE;
        end else if (confirm && confirm_bank == 1'(bank)) begin
          bank_state[bank] <= BANK_SHOWN;
        end else if (complete && fill_bank == 1'(bank)) begin
          bank_state[bank] <= BANK_COMPLETE;
        end else if (start && !frame.flush && fill_bank == 1'(bank)) begin
          bank_state[bank] <= BANK_FILLING;
        end
      end

      // Fill the banks in turn, and move off a bank that is still shown
      if (start && !frame.flush) begin
        newest_bank <= fill_bank;
      end
      if (complete) begin
        fill_bank <= !fill_bank;
      end else if (state == FRAME_IDLE && !fill_free && bank_state[!fill_bank] == BANK_FREE) begin
        fill_bank <= !fill_bank;
      end
    end
  end

  // Free the histogram RAM once no bank holds its counts
  always_comb begin
    hist_free = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_state[bank] == BANK_COMPLETE || bank_state[bank] == BANK_SHOWN) begin
        hist_free = 1'b0;
      end
    end
  end

  assign rd.bank_valid = bank_state[0] == BANK_SHOWN || bank_state[1] == BANK_SHOWN;
  assign rd.bank = shown_bank;
  assign frame.idle = state == FRAME_IDLE && fill_free;

  // Count the luma histogram
  logic                        read_hist;
  logic                        read_hist_word;
  logic [3:0][STATS_SUM_W-1:0] hist_data;
  logic [1:0]                  hist_corrected;
  logic                        hist_broken;
  logic                        count_broken;
  logic                        hist_inj_done;
  logic                        zone_inj_done;

  assign read_hist_word = rd.rd_en && rd.rd_addr >= STATS_ADDR_W'(STATS_ZONES);

  klt_stats_hist #(
      .LANES   (LANES),
      .CHANNELS(CHANNELS)
  ) u_hist (
      .clk           (clk),
      .rst           (rst),
      .flush         (frame.flush),
      .in_valid      (valid1),
      .in_rgb        (rgb1),
      .move          (move),
      .read_en       (read_hist_word),
      .read_word     (HIST_WORD_W'(rd.rd_addr - STATS_ADDR_W'(STATS_ZONES))),
      .read_data     (hist_data),
      .read_corrected(hist_corrected),
      .read_broken   (hist_broken),
      .update_broken (count_broken),
      .inj           (inj),
      .inj_done      (hist_inj_done),
      .busy          (hist_busy)
  );

  // Sum the zones
  logic                        read_zone;
  logic [3:0][STATS_SUM_W-1:0] zone_data;
  logic [1:0]                  zone_corrected;
  logic                        zone_broken;

  assign read_zone = rd.rd_en && rd.rd_addr < STATS_ADDR_W'(STATS_ZONES);

  klt_stats_zone #(
      .LANES   (LANES),
      .CHANNELS(CHANNELS),
      .BANKS   (BANKS)
  ) u_zone (
      .clk           (clk),
      .rst           (rst),
      .flush         (frame.flush),
      .start         (start1),
      .zone_on       (zone_on),
      .zone_h        (cfg.zone_h),
      .height        (geom.height),
      .clip_level    (cfg.clip_level),
      .in_valid      (valid1),
      .in_rgb        (rgb1),
      .in_hit        (hit1),
      .in_zone       (zone1),
      .in_row_done   (row_done1),
      .fill_bank     (fill_bank),
      .complete      (zone_complete),
      .read_en       (read_zone),
      .read_bank     (shown_bank),
      .read_addr     (ZONE_ADDR_W'(rd.rd_addr)),
      .read_data     (zone_data),
      .read_corrected(zone_corrected),
      .read_broken   (zone_broken),
      .inj           (inj),
      .inj_done      (zone_inj_done)
  );

  assign inj_done = zone_inj_done || hist_inj_done;

  // Read out
  logic read_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
      read_hist  <= 1'b0;
    end else begin
      read_valid <= rd.rd_en;
      read_hist  <= rd.rd_en && !read_zone;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      rd.rd_data <= read_hist ? hist_data : zone_data;
    end
  end

  // Report errors with the read word, and a bin found broken while counting
  // or at the move
  logic       read_broken;
  logic [1:0] read_corrected;

  assign read_broken = read_valid && (read_hist ? hist_broken : zone_broken);
  assign read_corrected = !read_valid ? '0 : read_hist ? hist_corrected : zone_corrected;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd.rd_error     <= 1'b0;
      rd.rd_corrected <= '0;
      fault.corrected <= '0;
      fault.fault     <= '0;
    end else begin
      rd.rd_error     <= read_broken;
      rd.rd_corrected <= read_corrected;
      fault.corrected <= CORR_W'(read_corrected);
      fault.fault     <= read_broken || count_broken ? FAULT_W'(1 << FLT_ECC_DATA) : '0;
    end
  end

  logic unused_geom;
  assign unused_geom = ^{geom.width, geom.bayer};

endmodule
