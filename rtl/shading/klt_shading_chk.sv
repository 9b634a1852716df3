// Shading assertions

module klt_shading_chk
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
    input logic                table_access,
    input logic [         1:0] engine_read,
    input logic [         1:0] engine_ready,
    input logic [         1:0] engine_swap
);

  int unsigned frame_pairs;
  int unsigned pairs;

  assign frame_pairs = int'(width) * int'(height) / 2;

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
  else $error("shading output changed before ready");

  // One output pair per input pair
  a_frame_pairs :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_valid && out_ready |-> out_sof == (pairs == 0))
  else $error("shading SOF after %0d pairs, expected one every %0d", pairs, frame_pairs);

  // No output while idle
  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !out_valid)
  else $error("shading output while idle");

  // Host table accesses never meet engine reads
  a_table_port :
  assert property (@(posedge clk) disable iff (rst) table_access |-> engine_read == '0)
  else $error("table port access during a row-gain pass");

  // A row starts only on prepared row gains
  a_row_ready :
  assert property (@(posedge clk) disable iff (rst || flush) (engine_swap & ~engine_ready) == '0)
  else $error("row started before its row gains were ready");

endmodule
