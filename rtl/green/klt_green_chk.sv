// Green reconstruction checker

module klt_green_chk
  import klt_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic                      flush,
    input logic [ WIDTH_W-1:0]       width,
    input logic [HEIGHT_W-1:0]       height,
    input logic                      idle,
    input logic                      in_valid,
    input logic                      in_ready,
    input logic                      in_sof,
    input logic                      out_valid,
    input logic                      out_ready,
    input logic                      out_sof,
    input logic                      out_eol,
    input logic [         1:0][27:0] out_data,
    input logic [         2:0]       out_case
);

  logic [23:0] in_pairs;
  logic [23:0] out_pairs;
  logic [23:0] frame_pairs;
  logic in_take;
  logic out_take;

  assign in_take = in_valid && in_ready;
  assign out_take = out_valid && out_ready;
  assign frame_pairs = 24'(width >> 1) * 24'(height);

  // Count pairs in and out of the frame in flight
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_pairs  <= '0;
      out_pairs <= '0;
    end else begin
      if (in_take) in_pairs <= in_sof ? 24'd1 : in_pairs + 1'b1;
      if (out_take) out_pairs <= out_sof ? 24'd1 : out_pairs + 1'b1;
    end
  end

  // Output holds until taken, unless a flush or reset ends it
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_sof
  ) && $stable(
      out_eol
  ))
  else $error("green output changed before ready");

  // Never more pairs out than in
  a_out_after_in :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_take && !out_sof |-> out_pairs < in_pairs)
  else $error("green output pair without an input pair");

  // The frame ends with exactly its own number of pairs
  a_frame_pairs :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_take && !out_sof && (out_pairs + 1'b1 == frame_pairs) |-> in_pairs == frame_pairs)
  else $error("green frame ended with a different number of pairs");

  // Expect the next frame only once the unit is idle
  a_sof_after_frame :
  assert property (@(posedge clk) disable iff (rst || flush) in_take && in_sof |-> idle)
  else $error("green input frame started while busy");

  // Nothing leaves while idle
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst) idle |-> !out_valid)
  else $error("green output while idle");

  // No transfer in reset
  a_reset_ready :
  assert property (@(posedge clk) rst |-> !in_ready)
  else $error("green input ready in reset");

  // Every case of the selection is reached
  c_case_one_h :
  cover property (@(posedge clk) out_take && out_case == 3'd1);
  c_case_one_v :
  cover property (@(posedge clk) out_take && out_case == 3'd2);
  c_case_two_h :
  cover property (@(posedge clk) out_take && out_case == 3'd3);
  c_case_two_v :
  cover property (@(posedge clk) out_take && out_case == 3'd4);
  c_case_blend :
  cover property (@(posedge clk) out_take && out_case == 3'd5);

endmodule
