// Colour-difference unit checks

module klt_cdiff_chk
  import klt_pkg::*;
(
    input logic               clk,
    input logic               rst,
    input logic               flush,
    input logic               idle,
    input logic               start,
    input logic               frame_done,
    input logic               take,
    input logic               in_valid,
    input logic               in_ready,
    input logic               in_sof,
    input logic               in_eol,
    input logic [4*PIX_W-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic               out_sof,
    input logic               out_eol,
    input logic [6*PIX_W-1:0] out_data,
    input logic               tail_blocked
);

  // Count pairs of the frame in flight
  int unsigned in_pairs;
  int unsigned out_pairs;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_pairs  <= 0;
      out_pairs <= 0;
    end else begin
      if (start) begin
        in_pairs  <= 1;
        out_pairs <= 0;
      end else if (take && !idle) begin
        in_pairs <= in_pairs + 1;
      end
      if (out_valid && out_ready) out_pairs <= out_pairs + 1;
    end
  end

  // Check stalled transfers
  logic [4*PIX_W+1:0] in_payload;
  logic [4*PIX_W+1:0] in_before;
  logic [6*PIX_W+1:0] out_payload;
  logic [6*PIX_W+1:0] out_before;
  logic in_stalled;
  logic out_stalled;

  assign in_payload  = {in_sof, in_eol, in_data};
  assign out_payload = {out_sof, out_eol, out_data};
  assign in_stalled  = in_valid && !in_ready && !flush;
  assign out_stalled = out_valid && !out_ready && !flush;

  always_ff @(posedge clk) begin
    in_before  <= in_payload;
    out_before <= out_payload;
  end

  input_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      in_stalled |=> in_valid && in_payload == in_before)
  else $error("input changed before ready");

  output_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_stalled |=> out_valid && out_payload == out_before)
  else $error("output changed before ready");

  // Check pairs per frame
  pair_per_pair :
  assert property (@(posedge clk) disable iff (rst || flush)
      frame_done |-> out_pairs + 1 == in_pairs)
  else $error("frame ended with %0d output pairs for %0d input pairs", out_pairs + 1, in_pairs);

  // Check quiet ports
  no_output_when_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !out_valid)
  else $error("output while idle");

  quiet_in_reset :
  assert property (@(posedge clk) rst |-> !out_valid && !in_ready)
  else $error("port active in reset");

  // Check the pass-2 tail slot
  tail_slot_free :
  assert property (@(posedge clk) disable iff (rst || flush) !tail_blocked)
  else $error("pass-2 tail met a word");

endmodule
