// Noise filter line buffer proof harness

module klt_tnr_lines_formal
  import klt_pkg::*;
#(
    parameter int unsigned COLUMN_W = 5
) (
    input logic       clk,
    input logic       y_valid,
    input logic       uv_valid,
    input logic       y_ref_valid,
    input logic       uv_ref_valid,
    input logic       y_ready,
    input logic       uv_ready,
    input logic       flush,
    input logic       start,
    input logic       use_ref,
    input logic [4:0] height,
    input logic [4:0] watch
);

  localparam int unsigned K = 2;
  localparam int unsigned SLOTS = K + 1;
  localparam int unsigned SEL_W = $clog2(SLOTS + 1);
  localparam logic [SEL_W-1:0] BYPASS = SEL_W'(SLOTS);
  localparam logic [COLUMN_W-1:0] LAST_COLUMN = '1;
  localparam int unsigned SLOT_W = 5 + PAIR_W;
  localparam int unsigned PAYLOAD_W = SLOT_W + 8 * YUV_W;
  localparam int unsigned LEVEL_STAGE = 5;
  localparam int unsigned STAGES = 6;
  localparam int unsigned HELD_STAGE = 2;

  // Feed states of the filter
  localparam logic [1:0] FEED_IDLE = 2'd0;
  localparam logic [1:0] FEED_READY = 2'd1;
  localparam logic [1:0] FEED_LIVE = 2'd2;
  localparam logic [1:0] FEED_GEN = 2'd3;

  logic rst = 1'b1;
  logic inj_done;
  logic idle;
  geom_cfg_t geom;
  tnr_cfg_t cfg;

  klt_pix_if #(.LANE_W(YUV_W)) y_in ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_in ();
  klt_pix_if #(.LANE_W(YUV_W)) y_ref ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_ref ();
  klt_pix_if #(.LANE_W(YUV_W)) y_out ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_out ();
  klt_fault_if fault ();

  always_ff @(posedge clk) rst <= 1'b0;

  // Lines of 2^COLUMN_W pairs, a held even height of 2 to 30, the filter on
  assign geom = '{width: WIDTH_W'(2 << COLUMN_W), height: HEIGHT_W'(height), bayer: BAYER_RGGB};

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
  end

  assign y_in.valid = y_valid;
  assign y_in.sof = 1'b0;
  assign y_in.eol = 1'b0;
  assign y_in.data = '0;
  assign uv_in.valid = uv_valid;
  assign uv_in.sof = 1'b0;
  assign uv_in.eol = 1'b0;
  assign uv_in.data = '0;
  assign y_ref.valid = y_ref_valid;
  assign y_ref.sof = 1'b0;
  assign y_ref.eol = 1'b0;
  assign y_ref.data = '0;
  assign uv_ref.valid = uv_ref_valid;
  assign uv_ref.sof = 1'b0;
  assign uv_ref.eol = 1'b0;
  assign uv_ref.data = '0;
  assign y_out.ready = y_ready;
  assign uv_out.ready = uv_ready;

  klt_tnr_filter u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .flush   (flush),
      .start   (start),
      .use_ref (use_ref),
      .y_in    (y_in),
      .uv_in   (uv_in),
      .y_ref   (y_ref),
      .uv_ref  (uv_ref),
      .y_out   (y_out),
      .uv_out  (uv_out),
      .idle    (idle),
      .fault   (fault),
      .inj     ('0),
      .inj_done(inj_done)
  );

  // Hold the height and the watched chroma column. A frame starts only while
  // the filter is idle, as the sequencer grants it.
  logic [4:0] height_q;
  logic [4:0] watch_q;

  always_ff @(posedge clk) begin
    height_q <= height;
    watch_q  <= watch;
  end

  always_comb begin
    if (!rst) begin
      assume (height == height_q);
      assume (watch == watch_q);
      assume (!start || idle);
    end
    assume (height[0] == 1'b0 && height >= 5'd2 && height <= 5'd30);
    assume ((32'(watch) >> COLUMN_W) == 0);
  end

  // Feed of the filter
  logic [1:0] state;
  logic [HEIGHT_W-1:0] row;
  logic [PAIR_W-1:0] column;
  logic tail_pending;
  logic en;
  logic accept;
  logic in_gen;

  assign state = u_dut.state;
  assign row = u_dut.row;
  assign column = u_dut.column;
  assign tail_pending = u_dut.tail_pending;
  assign en = u_dut.en;
  assign accept = u_dut.u_lines.accept;
  assign in_gen = (state == FEED_GEN);

  // Rows held by each line-buffer RAM, as the controller should place them
  logic [1:0] ghost_next;
  logic [SLOTS-1:0] slot_held;
  logic [HEIGHT_W-1:0] slot_row[SLOTS];
  logic [1:0] next_now;
  logic [SLOTS-1:0] held_now;
  logic lines_reset;
  logic lines_clear;

  assign lines_reset = rst || flush;
  assign lines_clear = start;
  assign next_now = lines_clear ? '0 : ghost_next;
  assign held_now = lines_clear ? '0 : slot_held;

  always_ff @(posedge clk) begin
    if (lines_reset) begin
      slot_held  <= '0;
      ghost_next <= '0;
    end else begin
      slot_held  <= held_now;
      ghost_next <= next_now;
      if (accept && column == '0 && !in_gen) begin
        slot_held[next_now] <= 1'b1;
        slot_row[next_now]  <= row;
        ghost_next          <= (next_now == 2'(K)) ? '0 : next_now + 1'b1;
      end
    end
  end

  function automatic logic [1:0] slot_back(logic [1:0] slot, int unsigned distance);
    return (int'(slot) >= distance) ? 2'(int'(slot) - distance) : 2'(int'(slot) + SLOTS - distance);
  endfunction

  function automatic logic [HEIGHT_W-1:0] reflect(logic signed [HEIGHT_W+1:0] position,
                                                  logic [4:0] rows);
    if (position < 0) return HEIGHT_W'(-position);
    if (position >= $signed((HEIGHT_W + 2)'(rows)))
      return HEIGHT_W'($signed((HEIGHT_W + 2)'(2 * rows)) - 2 - position);
    return HEIGHT_W'(position);
  endfunction

  // Rows begun in the frame, counting the current row once its first word
  // is taken
  logic checking;
  logic [HEIGHT_W-1:0] live_begun;
  logic [HEIGHT_W-1:0] gen_begun;
  logic [1:0] row_slot;

  assign checking   = !rst && !flush && state != FEED_IDLE;
  assign live_begun = in_gen ? HEIGHT_W'(height) : row + HEIGHT_W'(column != '0);
  assign gen_begun  = HEIGHT_W'(in_gen && column != '0);
  assign row_slot   = (column != '0) ? slot_back(next_now, 1) : next_now;

  // Feed counters
  always_comb begin
    if (!rst) begin
      assert (column <= PAIR_W'(LAST_COLUMN));
      assert (ghost_next < 2'(SLOTS));
      assert ((state == FEED_IDLE) || u_dut.filtered);
      if (tail_pending) assert (column == '0 && row != '0 && state != FEED_READY);
      case (state)
        FEED_IDLE:  assert (column == '0);
        FEED_READY: assert (row == '0 && column == '0);
        FEED_LIVE:  assert (row < HEIGHT_W'(height) && (row != '0 || column != '0));
        default:    assert (row == HEIGHT_W'(height));
      endcase
    end
  end

  // A flush wins over a start in the same cycle
  logic flushed;

  always_ff @(posedge clk) flushed <= !rst && flush;

  always_comb begin
    if (!rst && flushed) assert (state == FEED_IDLE && !u_dut.filtered);
  end

  // Row state of the line buffer against the rows the feed has placed
  always_comb begin
    if (checking) begin
      assert (u_dut.u_lines.live_base == ((live_begun > HEIGHT_W'(SLOTS)) ? 2'(SLOTS) : 2'(live_begun)));
      assert (u_dut.u_lines.gen_base == 1'(gen_begun));
      assert (u_dut.u_lines.slot_base == next_now);
      assert (u_dut.u_lines.flags_base == held_now);
      if (column != '0) assert (u_dut.u_lines.column == column);
      for (int unsigned distance = 1; distance <= SLOTS; distance++) begin
        if (distance <= int'(live_begun)) begin
          assert (held_now[slot_back(next_now, distance)]);
          assert (slot_row[slot_back(next_now, distance)] == live_begun - HEIGHT_W'(distance));
        end else begin
          assert (!held_now[slot_back(next_now, distance)]);
        end
      end
    end
  end

  // Every window row comes from the RAM that holds it, or from the input:
  // rows r - 2 to r for input row r, mirrored at both edges
  always_comb begin
    logic [HEIGHT_W-1:0] expected;
    logic [SLOTS-1:0] selected;
    if (checking) begin
      assert (u_dut.u_lines.word_addr == column);
      assert ((u_dut.u_lines.word_selected & u_dut.u_lines.word_write) == '0);
      assert ((u_dut.u_lines.word_selected & ~u_dut.u_lines.word_flags) == '0);
      assert (u_dut.u_lines.word_output == (row >= HEIGHT_W'(1)));
      if (in_gen)
        assert (u_dut.u_lines.word_write == '0);
        else assert (u_dut.u_lines.word_write == (SLOTS'(1) << row_slot));
      selected = '0;
      if (u_dut.u_lines.word_output) begin
        for (int unsigned index = 0; index <= K; index++) begin
          expected = reflect(
              $signed((HEIGHT_W + 2)'(row)) - (HEIGHT_W + 2)'(K) + (HEIGHT_W + 2)'(index), height);
          if (u_dut.u_lines.word_select[index] == BYPASS) begin
            assert (!in_gen && expected == row);
          end else begin
            assert (u_dut.u_lines.word_select[index] < SEL_W'(SLOTS));
            assert (held_now[u_dut.u_lines.word_select[index]]);
            assert (slot_row[u_dut.u_lines.word_select[index]] == expected);
            selected[u_dut.u_lines.word_select[index]] = 1'b1;
          end
        end
      end
      assert (u_dut.u_lines.word_selected == selected);
    end
  end

  // Output words carry their place: row parity and column
  typedef struct packed {
    logic                odd;
    logic [COLUMN_W-1:0] column;
  } place_t;

  function automatic place_t next_place(place_t place);
    return (place.column == LAST_COLUMN) ?
    '{odd: !place.odd, column: '0}
    :
    '{odd: place.odd, column: place.column + 1'b1}
    ;
  endfunction

  function automatic place_t slot_place(logic [SLOT_W-1:0] slot);
    return '{odd: slot[PAIR_W+3], column: slot[COLUMN_W-1:0]};
  endfunction

  // Pipeline stages from the oldest, each empty, a tail or an output word
  logic [STAGES-1:0] stage_word;
  logic [STAGES-1:0] stage_tail;
  logic [STAGES-1:0][SLOT_W-1:0] stage_slot;
  logic [SLOT_W-1:0] held_slot;
  logic [SLOT_W-1:0] slot3;

  assign held_slot = u_dut.u_motion.held_payload[PAYLOAD_W-1-:SLOT_W];
  assign slot3 = u_dut.u_motion.payload3[PAYLOAD_W-1-:SLOT_W];

  always_comb begin
    stage_word[0] = u_dut.valid[LEVEL_STAGE];
    stage_tail[0] = 1'b0;
    stage_slot[0] = {1'b0, u_dut.tag[LEVEL_STAGE].odd, 3'b0, u_dut.tag[LEVEL_STAGE].column};
    stage_word[1] = u_dut.motion_valid;
    stage_tail[1] = 1'b0;
    stage_slot[1] = u_dut.payload4.slot;
    stage_word[2] = u_dut.u_motion.held_valid;
    stage_tail[2] = 1'b0;
    stage_slot[2] = held_slot;
    stage_word[3] = u_dut.u_motion.valid3 && !u_dut.u_motion.tail3;
    stage_tail[3] = u_dut.u_motion.valid3 && u_dut.u_motion.tail3;
    stage_slot[3] = slot3;
    stage_word[4] = u_dut.lines_valid;
    stage_tail[4] = u_dut.side_valid[2] && u_dut.side_slot[2].tail;
    stage_slot[4] = u_dut.side_slot[2];
    stage_word[5] = u_dut.u_lines.s1_valid;
    stage_tail[5] = u_dut.side_valid[1] && u_dut.side_slot[1].tail;
    stage_slot[5] = u_dut.side_slot[1];
  end

  // Last output word out of the motion stage in this frame
  logic   x_valid;
  place_t x_place;

  always_ff @(posedge clk) begin
    if (rst || flush || start) begin
      x_valid <= 1'b0;
    end else if (en && u_dut.motion_valid) begin
      x_valid <= 1'b1;
      x_place <= slot_place(u_dut.payload4.slot);
    end
  end

  // The stages hold consecutive output words in order, the one in the level
  // stage being the last out of the motion stage, and the feed offers the
  // word after them. A tail follows only a row's last word. A row's first
  // word is kept from the word before it by a tail, or by an empty stage
  // from the motion unit's held word on, where a tail leaves its gap, which
  // keeps the chroma row's read and write apart.
  always_comb begin
    place_t wanted;
    place_t youngest;
    logic   have_word;
    logic   gap;
    if (!rst) begin
      wanted = x_valid ? next_place(x_place) : '0;
      youngest = x_place;
      have_word = x_valid;
      gap = !u_dut.valid[LEVEL_STAGE];
      if (u_dut.valid[LEVEL_STAGE]) begin
        assert (x_valid && slot_place(stage_slot[0]) == x_place);
        assert ((stage_slot[0][PAIR_W-1:0] >> COLUMN_W) == '0);
        gap = 1'b0;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        assert (!(stage_word[stage] && stage_tail[stage]));
        if (stage_word[stage]) begin
          assert (slot_place(stage_slot[stage]) == wanted);
          assert ((stage_slot[stage][PAIR_W-1:0] >> COLUMN_W) == '0);
          assert (!stage_slot[stage][PAIR_W+4]);
          if (have_word && wanted.column == '0) assert (gap);
          youngest = wanted;
          wanted = next_place(wanted);
          have_word = 1'b1;
          gap = 1'b0;
        end else if (stage_tail[stage]) begin
          if (have_word) assert (wanted.column == '0);
          gap = 1'b1;
        end else if (stage <= HELD_STAGE) begin
          gap = 1'b1;
        end
      end
      if (u_dut.lines_valid) assert (u_dut.side_valid[2] && !u_dut.side_slot[2].tail);
      if (u_dut.u_lines.s1_valid) assert (u_dut.side_valid[1] && !u_dut.side_slot[1].tail);
      if (tail_pending && have_word) assert (wanted.column == '0);
      if ((state == FEED_LIVE || state == FEED_GEN) && row != '0) begin
        assert (wanted == place_t'{odd: !row[0], column: column[COLUMN_W-1:0]});
        if (have_word && column == '0) assert (gap || tail_pending);
      end else if (state == FEED_IDLE) begin
        assert (!have_word || youngest == place_t'{odd: 1'b1, column: LAST_COLUMN});
      end else begin
        assert (!have_word);
      end
    end
  end

  // Watched chroma row word: written in an even row, not yet read
  logic [PAIR_W-1:0] write_addr;
  logic [PAIR_W-1:0] read_addr;
  logic watch_write;
  logic watch_read;
  logic held_q;
  logic held_expected;

  assign write_addr  = u_dut.u_chroma.write_addr;
  assign read_addr   = u_dut.u_chroma.read_addr;
  assign watch_write = u_dut.u_chroma.write && write_addr == PAIR_W'(watch);
  assign watch_read  = u_dut.u_chroma.read && read_addr == PAIR_W'(watch);

  always_ff @(posedge clk) begin
    if (rst || flush || start) begin
      held_q <= 1'b0;
    end else if (watch_write) begin
      held_q <= 1'b1;
    end else if (watch_read) begin
      held_q <= 1'b0;
    end
  end

  always_comb begin
    if (!x_valid) begin
      held_expected = 1'b0;
    end else if (!x_place.odd) begin
      held_expected = (x_place.column > COLUMN_W'(watch)) ||
          (x_place.column == COLUMN_W'(watch) && !u_dut.valid[LEVEL_STAGE]);
    end else begin
      held_expected = (x_place.column < COLUMN_W'(watch));
    end
  end

  // A chroma word is read only after the row above wrote it in this frame,
  // never written again before that read, and never read and written in
  // one cycle
  always_comb begin
    if (!rst) begin
      assert (held_q == held_expected);
      if (watch_read) assert (held_q);
      if (watch_write) assert (!held_q);
      assert (!(u_dut.u_chroma.write && u_dut.u_chroma.read));
      if (u_dut.u_chroma.write) assert (en && stage_word[0] && !stage_slot[0][PAIR_W+3]);
      if (u_dut.u_chroma.read) assert (en && stage_word[1] && stage_slot[1][PAIR_W+3]);
    end
  end

  // Reach a chroma read of the watched word, a read in the generated last
  // row and a second frame
  logic framed;

  always_ff @(posedge clk) begin
    if (rst) begin
      framed <= 1'b0;
    end else if (start && use_ref) begin
      framed <= 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      cover (watch_read);
      cover (watch_read && state == FEED_IDLE);
      cover (framed && start && use_ref && x_valid);
      cover (start && use_ref && flush);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{
    inj_done,
    y_out.valid,
    y_out.sof,
    y_out.eol,
    y_out.data,
    uv_out.valid,
    uv_out.sof,
    uv_out.eol,
    uv_out.data,
    fault.fault,
    fault.corrected
  };

endmodule
