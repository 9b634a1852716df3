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
    input logic                      malformed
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
      sof_waiting && !grant && !restart |=> sof_waiting)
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

endmodule
