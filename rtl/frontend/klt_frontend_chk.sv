// Front-end assertions

module klt_frontend_chk
  import klt_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic                flush,
    input logic [ WIDTH_W-1:0] width,
    input logic [HEIGHT_W-1:0] height,
    input logic                out_valid,
    input logic                out_ready,
    input logic                out_sof,
    input logic                out_eol,
    input logic [ 2*LIN_W-1:0] out_data,
    input logic                idle,
    input logic                en,
    input logic                lb_valid,
    input logic                cur_valid,
    input logic                cur_last,
    input logic                linear_input
);

  int unsigned frame_pairs;
  int unsigned pairs;

  assign frame_pairs = int'(width) * int'(height) / 2;

  // Count output pairs of the frame
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      pairs <= 0;
    end else if (out_valid && out_ready) begin
      pairs <= (pairs + 1 == frame_pairs) ? 0 : pairs + 1;
    end
  end

  // Output holds until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      {out_sof, out_eol, out_data}
  ))
  else $error("front-end output changed before ready");

  // One output pair per input pair
  a_frame_pairs :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && out_ready |-> out_sof == (pairs == 0))
  else $error("front-end SOF after %0d pairs, expected one every %0d", pairs, frame_pairs);

  // No output while idle
  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !out_valid)
  else $error("front-end output while idle");

  // A row end always meets the gap slot
  a_row_gap :
  assert property (@(posedge clk) disable iff (rst || flush) en && lb_valid |-> !(cur_valid && cur_last))
  else $error("front-end row started before the last pair of the previous row left");

  // Frames of both input kinds
  c_companded_frame :
  cover property (@(posedge clk) disable iff (rst) out_valid && out_ready && out_sof && !linear_input);
  c_linear_frame :
  cover property (@(posedge clk) disable iff (rst) out_valid && out_ready && out_sof && linear_input);

endmodule
