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
    input logic [$clog2(EB_DEPTH):0] stored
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

endmodule
