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
    input logic                      drop,
    input logic                      head_valid,
    input logic                      head_sof,
    input logic                      head_eol,
    input logic                      head_half,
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
    input logic                      push_sof
);

  localparam logic [$clog2(EB_DEPTH):0] FULL = ($clog2(EB_DEPTH) + 1)'(EB_DEPTH);

  // Ready follows reset only
  a_ready :
  assert property (@(posedge clk) s_axis_tready == !rst)
  else $error("s_axis_tready differs from reset");

  // Output holds until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst || restart)
      out_valid && !out_ready && !restart |=> out_valid && $stable(
      {out_sof, out_eol, out_data}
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

  // Judge each granted frame at the buffer head
  logic frame_active_q;
  logic [WIDTH_W-1:0] line_pixels_q;
  logic [HEIGHT_W-1:0] frame_lines_q;
  logic [WIDTH_W-1:0] pixels_before;
  logic [HEIGHT_W-1:0] lines_before;
  logic head_leave;
  logic head_early_sof;
  logic head_judged;
  logic head_bad;
  logic frame_complete;
  logic frame_bad;

  assign head_leave = head_enable && head_valid;
  assign head_early_sof = head_valid && head_sof && frame_active_q;
  assign head_judged = head_leave && (head_sof || frame_active_q) && !head_early_sof;
  assign pixels_before = head_sof ? '0 : line_pixels_q;
  assign lines_before = head_sof ? '0 : frame_lines_q;
  assign head_bad = head_half || pixels_before >= width ||
      (head_eol && pixels_before + WIDTH_W'(2) != width);
  assign frame_bad = (head_judged && head_bad) || head_early_sof;
  assign frame_complete = head_judged && !head_bad && head_eol && lines_before + 1'b1 == height;

  always_ff @(posedge clk) begin
    if (rst || restart) begin
      frame_active_q <= 1'b0;
      line_pixels_q  <= '0;
      frame_lines_q  <= '0;
    end else begin
      if (head_early_sof) begin
        frame_active_q <= 1'b0;
      end else if (head_judged) begin
        frame_active_q <= !head_bad && !frame_complete;
        if (head_eol) begin
          line_pixels_q <= '0;
          frame_lines_q <= lines_before + 1'b1;
        end else begin
          line_pixels_q <= pixels_before + WIDTH_W'(2);
          frame_lines_q <= lines_before;
        end
      end

      // An outside drop ends the frame without a fault
      if (drop && frame_active_q) frame_active_q <= 1'b0;
    end
  end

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

  // Test frame input
  localparam int unsigned GAP = 16;

  logic [PAIR_W-1:0] gen_pairs_q;
  logic [HEIGHT_W-1:0] gen_lines_q;
  logic [$clog2(GAP+1)-1:0] gen_idle_q;
  logic gen_line_ended_q;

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
      if (gen_eol) gen_lines_q <= gen_lines_q + 1'b1;
    end else if (gen_idle_q != '1) begin
      gen_idle_q <= gen_idle_q + 1'b1;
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
      gen_valid |-> gen_sof == (gen_pairs_q == '0 && gen_lines_q == '0))
  else $error("generated SOF misplaced");

  a_gen_lines :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid && gen_eol |-> gen_lines_q < height)
  else $error("generated frame longer than H lines");

  a_gen_frame_end :
  assert property (@(posedge clk) disable iff (rst || restart)
      gen_valid && gen_eol && gen_lines_q + 1'b1 == height && !test_start |=> !gen_busy)
  else $error("generator still busy after line H");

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
  c_line_long :
  cover property (@(posedge clk) disable iff (rst || restart)
      head_judged && !head_half && pixels_before >= width);
  c_lane0_beat :
  cover property (@(posedge clk) disable iff (rst || restart) head_judged && head_half);
  c_short_eol :
  cover property (@(posedge clk) disable iff (rst || restart)
      head_judged && !head_half && head_eol && pixels_before < width &&
      pixels_before + WIDTH_W'(2) != width);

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
