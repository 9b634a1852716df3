// Colour unit checker

module klt_color_chk (
    input logic        clk,
    input logic        rst,
    input logic        flush,
    input logic        idle,
    input logic        in_valid,
    input logic        in_ready,
    input logic        in_sof,
    input logic        y_valid,
    input logic        y_ready,
    input logic        y_sof,
    input logic        y_eol,
    input logic [19:0] y_data,
    input logic        uv_valid,
    input logic        uv_ready,
    input logic        uv_sof,
    input logic        uv_eol,
    input logic [19:0] uv_data
);

  localparam int unsigned COUNT_W = 32;

  // Hold outputs until taken. A flush drops a held beat, so a beat held in the
  // flush cycle may change in the next.
  a_y_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      y_valid && !y_ready && !flush |=> y_valid && $stable(
      {y_sof, y_eol, y_data}
  ))
  else $error("luma output changed before ready");

  a_uv_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      uv_valid && !uv_ready && !flush |=> uv_valid && $stable(
      {uv_sof, uv_eol, uv_data}
  ))
  else $error("chroma output changed before ready");

  // One luma beat for every input pair of a frame
  logic [COUNT_W-1:0] taken;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      taken <= '0;
    end else begin
      taken <= taken + COUNT_W'(in_valid && in_ready) - COUNT_W'(y_valid && y_ready);
    end
  end

  a_no_extra :
  assert property (@(posedge clk) disable iff (rst || flush)
      y_valid && y_ready |-> taken != '0 || (in_valid && in_ready))
  else $error("luma beat without an input pair");

  a_balanced_at_sof :
  assert property (@(posedge clk) disable iff (rst || flush)
      in_valid && in_ready && in_sof && idle |-> taken == '0)
  else $error("pairs left over at the start of a frame");

  // Nothing leaves while idle
  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !y_valid && !uv_valid)
  else $error("output while idle");

endmodule
