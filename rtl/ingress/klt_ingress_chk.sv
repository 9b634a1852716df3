// Input checker assertions

module klt_ingress_chk
  import klt_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      restart,
    input logic                      s_axis_tready,
    input logic                      out_valid,
    input logic                      out_ready,
    input logic                      out_sof,
    input logic                      out_eol,
    input logic [         EXP_W-1:0] out_exposure,
    input logic [       2*RAW_W-1:0] out_data,
    input logic                      idle,
    input logic                      sof_waiting,
    input logic                      grant,
    input logic                      push,
    input logic                      overflow,
    input logic [$clog2(EB_DEPTH):0] held,
    input logic [$clog2(EB_DEPTH):0] stored,
    input logic [       WIDTH_W-1:0] width,
    input logic [      HEIGHT_W-1:0] height,
    input logic [         EXP_W-1:0] exposures,
    input logic                      test_pair,
    input logic                      drop,
    input logic                      head_valid,
    input logic                      head_sof,
    input logic                      head_eol,
    input logic                      head_half,
    input logic [         EXP_W-1:0] head_exposure,
    input logic                      head_enable,
    input logic                      frame_end,
    input logic                      frame_abort,
    input logic                      malformed,
    input logic                      test_start,
    input logic                      test_end,
    input logic                      test_running,
    input logic [              31:0] test_dropped,
    input logic                      gen_busy,
    input logic                      gen_valid,
    input logic                      gen_sof,
    input logic                      gen_eol,
    input logic [         EXP_W-1:0] gen_exposure,
    input logic                      push_sof
);

  localparam logic [$clog2(EB_DEPTH):0] FULL = ($clog2(EB_DEPTH) + 1)'(EB_DEPTH);
  localparam int unsigned LONGER = MAX_EXPOSURES - 1;
  localparam int unsigned WORDS_W = 22;

  // Pool size and last exposure index for an exposure count
  function automatic logic [WORDS_W-1:0] pool_words(logic [EXP_W-1:0] last);
    return (last == EXP_W'(1)) ? WORDS_W'(2 * STORE_WORDS) : WORDS_W'(STORE_WORDS);
  endfunction

  function automatic logic [EXP_W-1:0] last_of(logic [EXP_W-1:0] count);
    return (count == '0) ? '0 : count - 1'b1;
  endfunction

  // Rows of the longer exposures that line N of the last exposure needs
  function automatic logic [HEIGHT_W-1:0] quad_rows(logic [HEIGHT_W-1:0] line);
    return {line[HEIGHT_W-1:1], 1'b0} + HEIGHT_W'(2);
  endfunction

  // Ready follows reset only
  a_ready :
  assert property (@(posedge clk) s_axis_tready == !rst)
  else $error("s_axis_tready differs from reset");

  // Output holds until taken or dropped
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst || restart)
      out_valid && !out_ready && !restart && !drop |=> out_valid && $stable(
      {out_sof, out_eol, out_exposure, out_data}
  ))
  else $error("ingress output changed before ready");

  // No output while idle
  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !out_valid)
  else $error("ingress output while idle");

  // Occupancy stays within the buffer
  a_held :
  assert property (@(posedge clk) disable iff (rst) held <= FULL && stored <= held)
  else $error("elastic buffer count out of range");

  // A beat is either stored or counted as overflow
  a_overflow :
  assert property (@(posedge clk) disable iff (rst) overflow |-> !push && held == FULL)
  else $error("overflow raised below a full buffer");

  // A waiting SOF stays until granted
  a_waiting :
  assert property (@(posedge clk) disable iff (rst || restart)
      sof_waiting && !grant && !restart && !test_start |=> sof_waiting)
  else $error("waiting SOF left without a grant");

  // Judge each granted frame at the buffer head, with the word counts and
  // line rules of the interface specification
  logic frame_active_q;
  logic [WIDTH_W-1:0] line_pixels_q;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] frame_lines_q;
  logic [MAX_EXPOSURES-1:0] started_q;
  logic [EXP_W-1:0] line_exposure_q;
  logic [EXP_W-1:0] last_q;
  logic [LONGER-1:0][1:0][WORDS_W-1:0] words_q;
  logic [WORDS_W-1:0] freed_q;
  logic [EXP_W-1:0] last;
  logic [WIDTH_W-1:0] pixels_before;
  logic [HEIGHT_W-1:0] lines_before;
  logic [WORDS_W-1:0] pool_index;
  logic head_start;
  logic head_leave;
  logic head_early_sof;
  logic head_judged;
  logic granted_q;
  logic cancelled_q;
  logic frame_drop;
  logic line_bad;
  logic index_bad;
  logic switch_bad;
  logic sof_order_bad;
  logic second_sof_bad;
  logic before_sof_bad;
  logic after_end_bad;
  logic room_bad;
  logic quad_bad;
  logic head_bad;
  logic frame_complete;
  logic frame_bad;

  assign head_start = head_sof && head_exposure == '0;
  assign head_leave = head_enable && head_valid;
  assign head_early_sof = head_valid && head_start && frame_active_q;
  assign head_judged = head_leave && ((head_start && !cancelled_q) || frame_active_q) &&
      !head_early_sof;

  // Follow the grant of the SOF at the head. An outside drop takes the frame
  // from its grant on, and a granted SOF that cannot leave in the drop cycle
  // leaves later unjudged.
  assign frame_drop = drop && (frame_active_q || granted_q) && !head_early_sof;

  always_ff @(posedge clk) begin
    if (rst || restart || test_start) begin
      granted_q   <= 1'b0;
      cancelled_q <= 1'b0;
    end else begin
      if (grant && sof_waiting) begin
        granted_q <= 1'b1;
      end else if (head_leave && head_start) begin
        granted_q <= 1'b0;
      end
      if (head_leave && head_start) begin
        cancelled_q <= 1'b0;
      end else if (frame_drop && granted_q) begin
        cancelled_q <= 1'b1;
      end
    end
  end

  assign last = head_start ? last_of(exposures) : last_q;
  assign pixels_before = head_start ? '0 : line_pixels_q;
  assign lines_before = (head_start || head_exposure > last) ? '0 : frame_lines_q[head_exposure];
  assign pool_index = (head_start || head_exposure >= last) ? '0 :
      words_q[head_exposure][lines_before[0]];

  assign line_bad = head_half || pixels_before >= width ||
      (head_eol && pixels_before + WIDTH_W'(2) != width);
  assign index_bad = !head_start && head_exposure > last;
  assign switch_bad = !head_start && !index_bad && pixels_before != '0 &&
      head_exposure != line_exposure_q;
  assign sof_order_bad = !head_start && !index_bad && head_sof && !started_q[head_exposure-1'b1];
  assign second_sof_bad = !head_start && !index_bad && head_sof && started_q[head_exposure];
  assign before_sof_bad = !index_bad && !head_sof && !started_q[head_exposure];
  assign after_end_bad = !index_bad && !head_sof && lines_before == height;
  assign room_bad = !head_start && head_exposure < last && pool_index >= pool_words(last) + freed_q;

  always_comb begin
    quad_bad = 1'b0;
    if (!head_start && last != '0 && head_exposure == last && pixels_before == '0) begin
      for (int index = 0; index < LONGER; index++) begin
        if (EXP_W'(index) < last && frame_lines_q[index] < quad_rows(lines_before)) begin
          quad_bad = 1'b1;
        end
      end
    end
  end

  assign head_bad = line_bad || index_bad || switch_bad || sof_order_bad || second_sof_bad ||
      before_sof_bad || after_end_bad || room_bad || quad_bad;
  assign frame_bad = (head_judged && head_bad) || head_early_sof;
  assign frame_complete = head_judged && !head_bad && !frame_drop && head_eol &&
      head_exposure == last && lines_before + 1'b1 == height;

  always_ff @(posedge clk) begin
    if (rst || restart) begin
      frame_active_q <= 1'b0;
      line_pixels_q  <= '0;
      frame_lines_q  <= '0;
      last_q         <= '0;
    end else begin
      if (head_early_sof) begin
        frame_active_q <= 1'b0;
      end else if (head_judged) begin
        frame_active_q <= !head_bad && !frame_complete;
        if (!head_bad) begin
          line_exposure_q <= head_exposure;
          if (head_start) begin
            last_q    <= last;
            started_q <= MAX_EXPOSURES'(1);
            frame_lines_q <= '0;
            words_q   <= '0;
            freed_q   <= '0;
          end else if (head_sof) begin
            started_q[head_exposure] <= 1'b1;
          end
          if (head_exposure < last) begin
            words_q[head_exposure][lines_before[0]] <= pool_index + 1'b1;
          end else if (last != '0 && lines_before[0]) begin
            freed_q <= freed_q + 1'b1;
          end
          if (head_eol) begin
            line_pixels_q <= '0;
            frame_lines_q[head_exposure] <= lines_before + 1'b1;
          end else begin
            line_pixels_q <= pixels_before + WIDTH_W'(2);
          end
        end
      end

      // An outside drop ends the frame without a fault
      if (frame_drop) frame_active_q <= 1'b0;
    end
  end

  // No beat of a dropped frame reaches the output
  logic dropped_q;

  always_ff @(posedge clk) begin
    if (rst || restart || test_start) begin
      dropped_q <= 1'b0;
    end else if (frame_drop) begin
      dropped_q <= 1'b1;
    end else if (head_judged && head_start && !head_bad) begin
      dropped_q <= 1'b0;
    end
  end

  a_drop_quiet :
  assert property (@(posedge clk) disable iff (rst || restart) dropped_q |-> !out_valid)
  else $error("beat of a dropped frame passed");

  // Abort and MALFORMED pulse together
  a_abort_fault :
  assert property (@(posedge clk) disable iff (rst) frame_abort == malformed)
  else $error("frame abort and MALFORMED differ");

  // A malformed frame always raises MALFORMED
  a_malformed :
  assert property (@(posedge clk) disable iff (rst || restart) frame_bad |=> malformed)
  else $error("malformed frame not flagged");

  // A well-formed frame never does
  a_well_formed :
  assert property (@(posedge clk) disable iff (rst || restart) !frame_bad |=> !malformed)
  else $error("MALFORMED raised on a well-formed beat");

  // Only a complete frame ends
  a_frame_end :
  assert property (@(posedge clk) disable iff (rst || restart) frame_complete |=> frame_end)
  else $error("complete frame did not end");

  a_frame_end_only :
  assert property (@(posedge clk) disable iff (rst || restart) !frame_complete |=> !frame_end)
  else $error("frame end without a complete frame");

  // Follow the passed stream, which the merge unit relies on
  logic out_take;
  logic out_start;
  logic [EXP_W-1:0] out_last;
  logic [EXP_W-1:0] out_last_q;
  logic out_line_open_q;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] out_lines_q;
  logic [HEIGHT_W-1:0] out_line;
  logic [LONGER-1:0][1:0][WORDS_W-1:0] out_words_q;
  logic [WORDS_W-1:0] out_freed_q;
  logic [WORDS_W-1:0] out_index;
  logic [WORDS_W-1:0] out_limit;
  logic out_quad_missing;

  assign out_take = out_valid && out_ready;
  assign out_start = out_sof && out_exposure == '0;
  assign out_last = out_start ? last_of(exposures) : out_last_q;
  assign out_line = (out_start || out_exposure > out_last) ? '0 : out_lines_q[out_exposure];
  assign out_index = (out_start || out_exposure >= out_last) ? '0 :
      out_words_q[out_exposure][out_line[0]];
  assign out_limit = out_start ? pool_words(out_last) : pool_words(out_last) + out_freed_q;

  always_comb begin
    out_quad_missing = 1'b0;
    if (!out_start && !out_line_open_q && out_exposure == out_last) begin
      for (int index = 0; index < LONGER; index++) begin
        if (EXP_W'(index) < out_last && out_lines_q[index] < quad_rows(out_line)) begin
          out_quad_missing = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_last_q      <= '0;
      out_line_open_q <= 1'b0;
      out_lines_q     <= '0;
      out_words_q     <= '0;
      out_freed_q     <= '0;
    end else if (out_take) begin
      out_line_open_q <= !out_eol;
      if (out_start) begin
        out_last_q  <= out_last;
        out_lines_q <= '0;
        out_words_q <= '0;
        out_freed_q <= '0;
      end
      if (out_exposure < out_last) begin
        out_words_q[out_exposure][out_line[0]] <= out_index + 1'b1;
      end else if (out_last != '0 && out_line[0]) begin
        out_freed_q <= (out_start ? '0 : out_freed_q) + 1'b1;
      end
      if (out_eol && out_exposure <= out_last) out_lines_q[out_exposure] <= out_line + 1'b1;
    end
  end

  // No passed beat has an index of E or more
  a_out_index :
  assert property (@(posedge clk) disable iff (rst) out_take |-> out_exposure <= out_last)
  else $error("ingress passed exposure %0d with %0d exposures", out_exposure, out_last + 1'b1);

  // A passed beat of a longer exposure never overwrites a word still to be merged
  a_out_store :
  assert property (@(posedge clk) disable iff (rst)
      out_take && out_exposure < out_last |-> out_index < out_limit)
  else $error("ingress passed pool word %0d with the limit at %0d", out_index, out_limit);

  // The last exposure never passes a line before the rows of its quad
  a_out_quad :
  assert property (@(posedge clk) disable iff (rst) out_take |-> !out_quad_missing)
  else $error("ingress passed line %0d of the last exposure before its quad", out_line);

  // Test frame input
  localparam int unsigned GAP = 16;

  logic [PAIR_W-1:0] gen_pairs_q;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] gen_lines_q;
  logic [HEIGHT_W-1:0] gen_line;
  logic [$clog2(GAP+1)-1:0] gen_idle_q;
  logic gen_line_ended_q;
  logic gen_load_q;
  logic [EXP_W-1:0] gen_last_q;
  logic gen_second_q;
  logic gen_frame_last;

  assign gen_line = (gen_exposure > gen_last_q) ? '0 : gen_lines_q[gen_exposure];

  assign gen_frame_last = gen_valid && gen_eol && gen_exposure == gen_last_q &&
      gen_line + 1'b1 == height;

  // Count the second frame of a pair from line 0 again
  always_ff @(posedge clk) begin
    if (rst || restart || test_start) begin
      gen_pairs_q      <= '0;
      gen_lines_q      <= '0;
      gen_idle_q       <= '0;
      gen_line_ended_q <= 1'b0;
    end else if (gen_valid) begin
      gen_idle_q       <= '0;
      gen_line_ended_q <= gen_eol;
      gen_pairs_q      <= gen_eol ? '0 : gen_pairs_q + 1'b1;
      if (gen_frame_last && gen_second_q) begin
        gen_lines_q <= '0;
      end else if (gen_eol && gen_exposure <= gen_last_q) begin
        gen_lines_q[gen_exposure] <= gen_line + 1'b1;
      end
    end else if (gen_idle_q != '1) begin
      gen_idle_q <= gen_idle_q + 1'b1;
    end
  end

  // Take the exposure count and the pair flag as the generator does, in the
  // cycle after the start
  always_ff @(posedge clk) begin
    if (rst) begin
      gen_load_q   <= 1'b0;
      gen_last_q   <= '0;
      gen_second_q <= 1'b0;
    end else begin
      gen_load_q <= test_start && !restart;
      if (gen_load_q) gen_last_q <= last_of(exposures);
      if (restart || test_start) begin
        gen_second_q <= 1'b0;
      end else if (gen_load_q) begin
        gen_second_q <= test_pair;
      end else if (gen_frame_last) begin
        gen_second_q <= 1'b0;
      end
    end
  end

  // No sensor beat enters while a test frame runs, except the SOF that ends it
  logic test_ended_q;

  always_ff @(posedge clk) begin
    if (rst || restart || test_start) begin
      test_ended_q <= 1'b0;
    end else if (test_end) begin
      test_ended_q <= 1'b1;
    end
  end

  a_sensor_blocked :
  assert property (@(posedge clk) disable iff (rst || restart)
      test_running && push && !gen_valid |-> push_sof && !gen_busy && test_ended_q)
  else $error("sensor beat stored while the test frame runs");

  a_test_end :
  assert property (@(posedge clk) disable iff (rst || restart)
      test_running && push && !gen_valid && !test_start |=> !test_running)
  else $error("test frame still running after the sensor SOF");

  a_gen_running :
  assert property (@(posedge clk) disable iff (rst) gen_busy |-> test_running)
  else $error("test frame generated outside a test");

  // Generated lines hold W/2 pairs and frames H lines
  a_gen_line :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid |-> gen_eol == (gen_pairs_q + 1'b1 == PAIR_W'(width >> 1)))
  else $error("generated line is not W/2 pairs long");

  a_gen_sof :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid |-> gen_sof == (gen_pairs_q == '0 && gen_line == '0))
  else $error("generated SOF misplaced");

  a_gen_index :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid |-> gen_exposure <= gen_last_q)
  else $error("generated exposure %0d past the last", gen_exposure);

  a_gen_lines :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid && gen_eol |-> gen_line < height)
  else $error("generated exposure longer than H lines");

  // Every exposure trails the one before it by two lines
  a_gen_stagger :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid && gen_pairs_q == '0 && gen_exposure != '0 |->
      gen_lines_q[gen_exposure-1'b1] == ((gen_line + 12'd2 < height) ? gen_line + 12'd3 : height))
  else $error("generated line %0d of exposure %0d out of its slot", gen_line, gen_exposure);

  a_gen_frame_end :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_frame_last && !gen_second_q && !test_start |=> !gen_busy)
  else $error("generator still busy after line H of the last exposure");

  // The generator stays busy for the second frame of a pair
  a_gen_pair :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_frame_last && gen_second_q && !test_start |=> gen_busy)
  else $error("second test frame did not follow the first");

  a_gen_gap :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid && gen_line_ended_q |-> gen_idle_q >= GAP)
  else $error("fewer than 16 idle cycles after a generated line");

  a_gen_stored :
  assert property (@(posedge clk) disable iff (rst) gen_valid && !restart && !test_start |-> push)
  else $error("generated beat not stored");

  // Dropped count only rises
  a_dropped :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      test_dropped
  ) |=> test_dropped >= $past(
      test_dropped
  ))
  else $error("TEST_DROPPED fell");

  // Malformation kinds at the buffer head
  c_early_sof :
  cover property (@(posedge clk) disable iff (rst || restart) head_early_sof);
  c_hdr_early_sof :
  cover property (@(posedge clk) disable iff (rst || restart) head_early_sof && last_q != '0);
  c_index :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && index_bad);
  c_switch :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && switch_bad);
  c_sof_order :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && sof_order_bad);
  c_second_sof :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && second_sof_bad);
  c_before_sof :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && before_sof_bad);
  c_after_end :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && after_end_bad);
  c_room :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && room_bad);
  c_quad :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && quad_bad);

  // Staggered frames, and each store limit reached
  c_frame_two :
  cover property (@(posedge clk) disable iff (rst || restart) frame_complete && last == EXP_W'(1));
  c_frame_three :
  cover property (@(posedge clk) disable iff (rst || restart) frame_complete && last == EXP_W'(2));
  c_limit_two :
  cover property (@(posedge clk) disable iff (rst)
      out_take && out_exposure < out_last && out_last == EXP_W'(1) &&
      out_index + 1'b1 == out_limit);
  c_limit_three :
  cover property (@(posedge clk) disable iff (rst)
      out_take && out_exposure < out_last && out_last == EXP_W'(2) &&
      out_index + 1'b1 == out_limit);
  c_line_long :
  cover property (@(posedge clk) disable iff (rst || restart)
      head_judged && !head_half && pixels_before >= width);
  c_lane0_beat :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && head_half);
  c_short_eol :
  cover property (@(posedge clk) disable iff (rst || restart)
      head_judged && !head_half && head_eol && pixels_before < width &&
      pixels_before + WIDTH_W'(2) != width);

  // Outside drops at the grant and inside the frame
  c_drop_granted :
  cover property (@(posedge clk) disable iff (rst || restart) frame_drop && granted_q);
  c_drop_in_frame :
  cover property (@(posedge clk) disable iff (rst || restart) frame_drop && frame_active_q);

  // Beats past the last line wait for SOF and are dropped silently
  c_stray_beat :
  cover property (@(posedge clk) disable iff (rst || restart)
      head_leave && !head_sof && !frame_active_q && !test_running);

  // Elastic buffer at its limit, then past it
  c_buffer_full :
  cover property (@(posedge clk) disable iff (rst) held == FULL);
  c_overflow :
  cover property (@(posedge clk) disable iff (rst) overflow);

endmodule
