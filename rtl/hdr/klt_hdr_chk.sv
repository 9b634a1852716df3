// Merge unit assertions

module klt_hdr_chk
  import klt_pkg::*;
#(
    parameter int unsigned LATENCY = 14
) (
    input logic                                        clk,
    input logic                                        rst,
    input logic                                        flush,
    input logic [              1:0]                    exposures,
    input logic                                        out_valid,
    input logic                                        out_ready,
    input logic                                        out_sof,
    input logic                                        out_eol,
    input logic [      2*LIN_W-1:0]                    out_data,
    input logic                                        idle,
    input logic                                        live,
    input logic                                        beat_last,
    input logic [ STORE_DATA_W-1:0]                    beat_data,
    input logic                                        store_write,
    input logic                                        store_read,
    input logic [  STORE_BANKS-1:0]                    bank_write,
    input logic [  STORE_BANKS-1:0]                    bank_read,
    input logic [  STORE_BANKS-1:0]                    marked,
    input logic [      LATENCY-1:0]                    pipe_valid,
    input logic [    HDR_STEPS-1:0][HDR_WEIGHT_FRAC:0] weight,
    input logic [    HDR_STEPS-1:0][              1:0] clip_taken,
    input logic [       CORR_W-1:0]                    corrected,
    input logic                                        uncorrectable,
    input logic [      WIDTH_W-1:0]                    width,
    input logic [     HEIGHT_W-1:0]                    height,
    input logic                                        take,
    input logic                                        beat_sof,
    input logic                                        beat_eol,
    input logic [        EXP_W-1:0]                    beat_exposure,
    input logic [ STORE_ADDR_W-1:0]                    store_addr,
    input logic [MAX_EXPOSURES-1:0][     HEIGHT_W-1:0] lines
);

  localparam int unsigned DEPTH = 32;

  // Pipeline slots of the weights and of the clip stage of each step
  localparam int unsigned WEIGHT_SLOT = 6;
  localparam int unsigned FIRST_CLIP_SLOT = 8;
  localparam int unsigned SECOND_CLIP_SLOT = 12;
  localparam logic [HDR_WEIGHT_FRAC:0] WEIGHT_ONE = 1 << HDR_WEIGHT_FRAC;

  logic [STORE_BANKS-1:0] needed;
  logic [STORE_DATA_W-1:0] passed[DEPTH];
  logic [$clog2(DEPTH)-1:0] head;
  logic [$clog2(DEPTH)-1:0] tail;
  int in_flight;
  logic out_take;
  logic bank_clash;
  logic [2*LIN_W-1:0] passed_wide;

  assign out_take = out_valid && out_ready;
  assign needed   = (exposures == 2'd3) ? 4'b1111 : 4'b0011;

  // Hold the last-exposure beats in flight
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_flight <= 0;
      head <= '0;
      tail <= '0;
    end else begin
      in_flight <= in_flight + int'(live && beat_last) - int'(out_take);
      if (live && beat_last) begin
        passed[tail] <= beat_data;
        tail <= tail + 1'b1;
      end
      if (out_take) begin
        head <= head + 1'b1;
      end
    end
  end

  assign passed_wide = {
    LIN_W'(passed[head][STORE_DATA_W-1:RAW_W]), LIN_W'(passed[head][RAW_W-1:0])
  };

  // Output holds until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      !rst && out_valid && !out_ready && !flush |=> out_valid && $stable(
      {out_sof, out_eol, out_data}
  ))
  else $error("merge output changed before ready");

  // One output pair per last-exposure beat
  a_one_out :
  assert property (@(posedge clk) disable iff (rst || flush) !rst && out_take |-> in_flight > 0)
  else $error("merge output pair without a last-exposure beat");

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst || flush) !rst |-> in_flight <= DEPTH - 2)
  else $error("merge unit holds %0d beats", in_flight);

  a_idle :
  assert property (@(posedge clk) disable iff (rst || flush) !rst && idle |-> in_flight == 0 && !out_valid)
  else $error("merge unit idle with %0d beats inside", in_flight);

  // One exposure passes through unchanged
  a_pass :
  assert property (@(posedge clk) disable iff (rst || flush)
      !rst && out_take && exposures <= 2'd1 |-> out_data == passed_wide)
  else $error("merge output %h with one exposure, input %h", out_data, passed_wide);

  // One access per bank
  assign bank_clash = (store_write && store_read) || (bank_write & (bank_write - 1'b1)) != '0 ||
      (bank_write & bank_read) != '0;

  a_bank_access :
  assert property (@(posedge clk) disable iff (rst) !rst |-> !bank_clash)
  else $error("stagger store bank accessed twice in a cycle");

  // Every word read has been written in this frame
  a_read_marked :
  assert property (@(posedge clk) disable iff (rst) !rst && store_read |-> (needed & ~marked) == '0)
  else $error("stagger store read of an unwritten word, marks %b", marked);

  // Exposure counts
  c_two :
  cover property (@(posedge clk) disable iff (rst) out_take && exposures == 2'd2);
  c_three :
  cover property (@(posedge clk) disable iff (rst) out_take && exposures == 2'd3);

  // Blend band and clip bound of each step
  c_band_first :
  cover property (@(posedge clk) disable iff (rst)
      pipe_valid[WEIGHT_SLOT] && weight[0] != '0 && weight[0] < WEIGHT_ONE);
  c_band_second :
  cover property (@(posedge clk) disable iff (rst)
      pipe_valid[WEIGHT_SLOT] && weight[1] != '0 && weight[1] < WEIGHT_ONE);
  c_clip_first :
  cover property (@(posedge clk) disable iff (rst) pipe_valid[FIRST_CLIP_SLOT] && clip_taken[0] != '0);
  c_clip_second :
  cover property (@(posedge clk) disable iff (rst) pipe_valid[SECOND_CLIP_SLOT] && clip_taken[1] != '0);

  // Store errors
  c_corrected :
  cover property (@(posedge clk) disable iff (rst) corrected != '0);
  c_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) uncorrectable);

  // Every bank written and read
  c_write_bank0 :
  cover property (@(posedge clk) disable iff (rst) bank_write[0]);
  c_read_bank0 :
  cover property (@(posedge clk) disable iff (rst) bank_read[0]);
  c_write_bank1 :
  cover property (@(posedge clk) disable iff (rst) bank_write[1]);
  c_read_bank1 :
  cover property (@(posedge clk) disable iff (rst) bank_read[1]);
  c_write_bank2 :
  cover property (@(posedge clk) disable iff (rst) bank_write[2]);
  c_read_bank2 :
  cover property (@(posedge clk) disable iff (rst) bank_read[2]);
  c_write_bank3 :
  cover property (@(posedge clk) disable iff (rst) bank_write[3]);
  c_read_bank3 :
  cover property (@(posedge clk) disable iff (rst) bank_read[3]);

  // Stream position of every exposure, from the interface rules
  localparam int unsigned INDEX_W = 21;

  logic stream_frame;
  logic [MAX_EXPOSURES-1:0] stream_started;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] stream_lines;
  logic [PAIR_W-1:0] stream_column;
  logic [EXP_W-1:0] stream_exposure;
  logic [EXP_W-1:0] last;
  logic [PAIR_W-1:0] row_pairs;
  logic [INDEX_W-1:0] pool_words;
  logic beat_start;
  logic beat_inside;
  logic beat_longer;
  logic beat_final;
  logic [PAIR_W-1:0] column_now;
  logic [HEIGHT_W-1:0] row_now;
  logic [INDEX_W-1:0] index_now;
  logic [INDEX_W-1:0] passed_odd;
  logic quad_ready;

  function automatic logic [INDEX_W-1:0] row_base(logic [HEIGHT_W-1:0] row,
                                                  logic [PAIR_W-1:0] pairs);
    return INDEX_W'(row >> 1) * INDEX_W'(pairs);
  endfunction

  assign last = EXP_W'(exposures) - 1'b1;
  assign row_pairs = PAIR_W'(width >> 1);
  assign pool_words = (exposures == 2'd2) ? INDEX_W'(2 * STORE_WORDS) : INDEX_W'(STORE_WORDS);
  assign beat_start = take && beat_sof && beat_exposure == '0;
  assign beat_inside = take && !beat_start && stream_frame && beat_exposure <= last;
  assign beat_longer = beat_exposure < last;
  assign column_now = beat_start ? '0 : stream_column;
  assign row_now = (beat_start || beat_exposure > last) ? '0 : stream_lines[beat_exposure];
  assign index_now = row_base(row_now, row_pairs) + INDEX_W'(column_now);
  assign beat_final = beat_inside && beat_eol && !beat_longer && row_now + 1'b1 == height;

  always_comb begin
    passed_odd = row_base(stream_lines[last], row_pairs);
    if (stream_exposure == last && stream_lines[last][0]) passed_odd += INDEX_W'(stream_column);
    quad_ready = 1'b1;
    for (int exposure = 0; exposure < MAX_EXPOSURES - 1; exposure++) begin
      if (EXP_W'(exposure) < last &&
          stream_lines[exposure] < (stream_lines[last] | HEIGHT_W'(1)) + 1'b1) begin
        quad_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      stream_frame   <= 1'b0;
      stream_started <= '0;
      stream_lines   <= '0;
      stream_column  <= '0;
    end else if (beat_start || beat_inside) begin
      if (beat_start) begin
        stream_frame   <= 1'b1;
        stream_started <= MAX_EXPOSURES'(1);
        stream_lines   <= '0;
      end else if (beat_sof) begin
        stream_started[beat_exposure] <= 1'b1;
      end
      stream_exposure <= beat_exposure;
      stream_column   <= beat_eol ? '0 : column_now + 1'b1;
      if (beat_eol) stream_lines[beat_exposure] <= row_now + 1'b1;
      if (beat_final) stream_frame <= 1'b0;
    end
  end

  // Beats the unit takes keep the exposure and stagger rules
  a_rule_index :
  assert property (@(posedge clk) disable iff (rst)
      take && stream_frame && !beat_start |-> beat_exposure <= last)
  else $error("merge unit took exposure %0d of %0d", beat_exposure, exposures);

  // A line that runs past W without tlast is flagged at its next beat, so its
  // last pair arrives without eol and only a frame SOF may follow it
  a_rule_line :
  assert property (@(posedge clk) disable iff (rst)
      beat_start || beat_inside |-> !beat_eol || column_now + 1'b1 == row_pairs)
  else $error("exposure %0d line %0d ends at pair %0d", beat_exposure, row_now, column_now);

  a_rule_overrun :
  assert property (@(posedge clk) disable iff (rst) beat_inside |-> stream_column < row_pairs)
  else $error("exposure %0d line %0d runs past its width", beat_exposure, row_now);

  a_rule_switch :
  assert property (@(posedge clk) disable iff (rst)
      beat_inside && stream_column != '0 |-> !beat_sof && beat_exposure == stream_exposure)
  else $error("exposure %0d inside a line of exposure %0d", beat_exposure, stream_exposure);

  a_rule_order :
  assert property (@(posedge clk) disable iff (rst)
      beat_inside |-> (beat_sof ? !stream_started[beat_exposure] &&
          stream_started[beat_exposure-1'b1] : stream_started[beat_exposure] &&
          stream_lines[beat_exposure] < height))
  else $error("exposure %0d out of order, SOF %b", beat_exposure, beat_sof);

  a_rule_room :
  assert property (@(posedge clk) disable iff (rst)
      beat_inside && beat_longer |-> index_now < pool_words + passed_odd)
  else $error("exposure %0d word %0d overruns the pool", beat_exposure, index_now);

  a_rule_quad :
  assert property (@(posedge clk) disable iff (rst)
      beat_inside && !beat_longer && last != '0 && stream_column == '0 |-> quad_ready)
  else $error("last exposure line %0d starts before its quad is stored", row_now);

  // Store access follows the pool map
  logic [STORE_BANKS-1:0] expect_write;
  logic [STORE_BANKS-1:0] expect_read;

  always_comb begin
    expect_write = '0;
    expect_read  = '0;
    if ((beat_start || beat_inside) && last != '0) begin
      if (beat_longer) begin
        if (exposures == 2'd3) expect_write[{beat_exposure[0], row_now[0]}] = 1'b1;
        else expect_write[{index_now[STORE_ADDR_W], row_now[0]}] = 1'b1;
      end else if (exposures == 2'd3) begin
        expect_read = '1;
      end else begin
        expect_read = index_now[STORE_ADDR_W] ? 4'b1100 : 4'b0011;
      end
    end
  end

  a_store_map :
  assert property (@(posedge clk) disable iff (rst)
      bank_write == expect_write && bank_read == expect_read &&
      ((bank_write | bank_read) == '0 || store_addr == index_now[STORE_ADDR_W-1:0]))
  else
    $error(
        "store access w %b r %b at %h, expected w %b r %b at %h",
        bank_write,
        bank_read,
        store_addr,
        expect_write,
        expect_read,
        index_now[STORE_ADDR_W-1:0]
    );

  // Shadow of every store word: the frame that wrote it, its pool index and
  // the rows of its quad that have read it
  int unsigned frame_number;
  int unsigned frame_now;
  int unsigned word_frame[STORE_BANKS][STORE_WORDS];
  logic [INDEX_W-1:0] word_index[STORE_BANKS][STORE_WORDS];
  logic [1:0] word_reads[STORE_BANKS][STORE_WORDS];
  int unread;
  int unread_next;
  logic read_stale;
  logic overwrite_unread;
  logic overwrite_read;
  logic final_q;

  assign frame_now = (flush || beat_start) ? frame_number + 1 : frame_number;

  always_comb begin
    read_stale = 1'b0;
    overwrite_unread = 1'b0;
    overwrite_read = 1'b0;
    unread_next = (flush || beat_start) ? 0 : unread;
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      if (bank_read[bank]) begin
        if (word_frame[bank][store_addr] != frame_now ||
            word_index[bank][store_addr] != index_now) begin
          read_stale = 1'b1;
        end else if (word_reads[bank][store_addr] != 2'b11 &&
                     (word_reads[bank][store_addr] | (row_now[0] ? 2'b10 : 2'b01)) == 2'b11) begin
          unread_next--;
        end
      end
      if (bank_write[bank]) begin
        if (word_frame[bank][store_addr] == frame_now) begin
          overwrite_unread = word_reads[bank][store_addr] != 2'b11;
          overwrite_read   = word_reads[bank][store_addr] == 2'b11;
        end
        unread_next++;
      end
    end
  end

  // Clear the shadow in reset, because a random start may fill it
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_number <= 1;
      unread <= 0;
      final_q <= 1'b0;
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        for (int word = 0; word < STORE_WORDS; word++) begin
          word_frame[bank][word] <= 0;
        end
      end
    end else begin
      frame_number <= frame_now;
      unread <= unread_next;
      final_q <= beat_final;
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        if (bank_write[bank]) begin
          word_frame[bank][store_addr] <= frame_now;
          word_index[bank][store_addr] <= index_now;
          word_reads[bank][store_addr] <= '0;
        end else if (bank_read[bank] && word_frame[bank][store_addr] == frame_now) begin
          word_reads[bank][store_addr] <= word_reads[bank][store_addr] |
              (row_now[0] ? 2'b10 : 2'b01);
        end
      end
    end
  end

  a_store_read_written :
  assert property (@(posedge clk) disable iff (rst) !read_stale)
  else $error("store read at %h finds no word %0d of this frame", store_addr, index_now);

  a_store_overwrite :
  assert property (@(posedge clk) disable iff (rst) !overwrite_unread)
  else $error("store word at %h overwritten before both rows read it", store_addr);

  a_store_frame_end :
  assert property (@(posedge clk) disable iff (rst) final_q |-> unread == 0)
  else $error("%0d store words of the frame never read", unread);

  c_store_overwrite :
  cover property (@(posedge clk) disable iff (rst) overwrite_read);

  // Line counters step by one, clear or hold, as the safety copies expect
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines_q;
  logic lines_jump;

  always_ff @(posedge clk) lines_q <= lines;

  always_comb begin
    lines_jump = 1'b0;
    for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
      if (lines[exposure] != lines_q[exposure] && lines[exposure] != lines_q[exposure] + 1'b1 &&
          lines[exposure] != '0) begin
        lines_jump = 1'b1;
      end
    end
  end

  a_lines_step :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> !lines_jump)
  else $error("line counters jump from %h to %h", lines_q, lines);

endmodule
