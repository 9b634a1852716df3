// Noise filter checker

module klt_tnr_chk
  import klt_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic                           flush,
    input logic                           start,
    input logic                           filtered,
    input logic                           idle,
    input logic [ WIDTH_W-1:0]            width,
    input logic [HEIGHT_W-1:0]            height,
    input logic                           y_in_valid,
    input logic                           y_in_ready,
    input logic                           y_in_sof,
    input logic                           y_in_eol,
    input logic [         1:0][YUV_W-1:0] y_in_data,
    input logic                           uv_in_valid,
    input logic                           uv_in_ready,
    input logic                           uv_in_sof,
    input logic                           uv_in_eol,
    input logic [         1:0][YUV_W-1:0] uv_in_data,
    input logic                           y_ref_valid,
    input logic                           y_ref_ready,
    input logic                           uv_ref_valid,
    input logic                           uv_ref_ready,
    input logic                           y_out_valid,
    input logic                           y_out_ready,
    input logic                           y_out_sof,
    input logic                           y_out_eol,
    input logic [         1:0][YUV_W-1:0] y_out_data,
    input logic                           uv_out_valid,
    input logic                           uv_out_ready,
    input logic                           uv_out_sof,
    input logic                           uv_out_eol,
    input logic [         1:0][YUV_W-1:0] uv_out_data,
    input logic                           take,
    input logic                           chroma_take,
    input logic                           take_first,
    input logic                           take_last,
    input logic [         3:0]            take_sof,
    input logic [         3:0]            take_eol,
    input logic                           chroma_write,
    input logic                           chroma_read,
    input logic [  PAIR_W-1:0]            chroma_write_addr,
    input logic [  PAIR_W-1:0]            chroma_read_addr,
    input logic                           chroma_fixed,
    input logic                           chroma_broken,
    input logic                           lines_accept,
    input logic                           lines_first,
    input logic                           lines_last,
    input logic                           lines_gen,
    input logic [  PAIR_W-1:0]            lines_addr
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned Y_IN = 0;
  localparam int unsigned UV_IN = 1;
  localparam int unsigned Y_REF = 2;
  localparam int unsigned UV_REF = 3;

  logic y_in_take;
  logic uv_in_take;
  logic y_out_take;
  logic uv_out_take;
  logic [PAIR_W-1:0] row_pairs;
  logic [COUNT_W-1:0] frame_pairs;

  assign y_in_take   = y_in_valid && y_in_ready;
  assign uv_in_take  = uv_in_valid && uv_in_ready;
  assign y_out_take  = y_out_valid && y_out_ready;
  assign uv_out_take = uv_out_valid && uv_out_ready;
  assign row_pairs   = PAIR_W'(width >> 1);
  assign frame_pairs = COUNT_W'(width >> 1) * COUNT_W'(height);

  // Inputs hold their beat until taken
  a_y_in_stable :
  assert property (@(posedge clk) disable iff (rst)
      y_in_valid && !y_in_ready && !flush |=> y_in_valid && $stable(
      {y_in_sof, y_in_eol, y_in_data}
  ))
  else $error("luma input changed before ready");

  a_uv_in_stable :
  assert property (@(posedge clk) disable iff (rst)
      uv_in_valid && !uv_in_ready && !flush |=> uv_in_valid && $stable(
      {uv_in_sof, uv_in_eol, uv_in_data}
  ))
  else $error("chroma input changed before ready");

  // Outputs hold their beat until taken
  a_y_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      y_out_valid && !y_out_ready && !flush |=> y_out_valid && $stable(
      {y_out_sof, y_out_eol, y_out_data}
  ))
  else $error("luma output changed before ready");

  a_uv_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      uv_out_valid && !uv_out_ready && !flush |=> uv_out_valid && $stable(
      {uv_out_sof, uv_out_eol, uv_out_data}
  ))
  else $error("chroma output changed before ready");

  // No beat is taken in a flush cycle
  a_flush_y_in :
  assert property (@(posedge clk) disable iff (rst) flush |-> !y_in_take)
  else $error("luma beat taken during a flush");

  a_flush_uv_in :
  assert property (@(posedge clk) disable iff (rst) flush |-> !uv_in_take)
  else $error("chroma beat taken during a flush");

  a_flush_y_ref :
  assert property (@(posedge clk) disable iff (rst) flush |-> !(y_ref_valid && y_ref_ready))
  else $error("luma reference beat taken during a flush");

  a_flush_uv_ref :
  assert property (@(posedge clk) disable iff (rst) flush |-> !(uv_ref_valid && uv_ref_ready))
  else $error("chroma reference beat taken during a flush");

  // The four streams of a filtered frame advance in step
  a_y_ref_in_step :
  assert property (@(posedge clk) disable iff (rst || flush)
      take |-> take_sof[Y_REF] == take_sof[Y_IN] && take_eol[Y_REF] == take_eol[Y_IN])
  else
    $error(
        "luma reference sof %b eol %b beside input sof %b eol %b",
        take_sof[Y_REF],
        take_eol[Y_REF],
        take_sof[Y_IN],
        take_eol[Y_IN]
    );

  a_uv_ref_in_step :
  assert property (@(posedge clk) disable iff (rst || flush)
      chroma_take |-> take_sof[UV_REF] == take_sof[UV_IN] && take_eol[UV_REF] == take_eol[UV_IN])
  else
    $error(
        "chroma reference sof %b eol %b beside input sof %b eol %b",
        take_sof[UV_REF],
        take_eol[UV_REF],
        take_sof[UV_IN],
        take_eol[UV_IN]
    );

  a_input_rows :
  assert property (@(posedge clk) disable iff (rst || flush)
      take |-> take_sof[Y_IN] == take_first && take_eol[Y_IN] == take_last)
  else
    $error(
        "luma input sof %b eol %b where the filter counts first %b last %b",
        take_sof[Y_IN],
        take_eol[Y_IN],
        take_first,
        take_last
    );

  // One output beat for every input beat
  logic [COUNT_W-1:0] y_held;
  logic [COUNT_W-1:0] uv_held;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      y_held  <= '0;
      uv_held <= '0;
    end else begin
      y_held  <= y_held + COUNT_W'(y_in_take) - COUNT_W'(y_out_take);
      uv_held <= uv_held + COUNT_W'(uv_in_take) - COUNT_W'(uv_out_take);
    end
  end

  a_y_no_extra :
  assert property (@(posedge clk) disable iff (rst || flush) y_out_take |-> y_held != '0)
  else $error("luma beat out without its input beat");

  a_uv_no_extra :
  assert property (@(posedge clk) disable iff (rst || flush) uv_out_take |-> uv_held != '0)
  else $error("chroma beat out without its input beat");

  a_y_balanced :
  assert property (@(posedge clk) disable iff (rst || flush) idle |-> y_held == '0)
  else $error("idle with %0d luma beats not out", y_held);

  a_uv_balanced :
  assert property (@(posedge clk) disable iff (rst || flush) idle |-> uv_held == '0)
  else $error("idle with %0d chroma beats not out", uv_held);

  // A flush wins over a start in the same cycle
  a_flush_start :
  assert property (@(posedge clk) disable iff (rst) flush |=> !filtered)
  else $error("frame filtered after a flush in its start cycle");

  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !y_out_valid && !uv_out_valid)
  else $error("output while idle");

  // Frame flags of the filtered outputs
  logic [COUNT_W-1:0] y_out_pairs;
  logic [COUNT_W-1:0] uv_out_pairs;

  always_ff @(posedge clk) begin
    if (rst || flush || start) begin
      y_out_pairs  <= '0;
      uv_out_pairs <= '0;
    end else begin
      if (y_out_take) y_out_pairs <= y_out_pairs + 1'b1;
      if (uv_out_take) uv_out_pairs <= uv_out_pairs + 1'b1;
    end
  end

  a_y_out_sof :
  assert property (@(posedge clk) disable iff (rst || flush)
      filtered && y_out_take |-> y_out_sof == (y_out_pairs == '0))
  else $error("luma output sof %b at beat %0d", y_out_sof, y_out_pairs);

  a_y_out_eol :
  assert property (@(posedge clk) disable iff (rst || flush)
      filtered && y_out_take |->
      y_out_eol == (y_out_pairs % COUNT_W'(row_pairs) == COUNT_W'(row_pairs) - 1))
  else $error("luma output eol %b at beat %0d", y_out_eol, y_out_pairs);

  a_y_out_count :
  assert property (@(posedge clk) disable iff (rst || flush)
      filtered && y_out_take |-> y_out_pairs < frame_pairs)
  else $error("luma output beat %0d past the frame", y_out_pairs);

  a_uv_out_sof :
  assert property (@(posedge clk) disable iff (rst || flush)
      filtered && uv_out_take |-> uv_out_sof == (uv_out_pairs == '0))
  else $error("chroma output sof %b at beat %0d", uv_out_sof, uv_out_pairs);

  a_uv_out_eol :
  assert property (@(posedge clk) disable iff (rst || flush)
      filtered && uv_out_take |->
      uv_out_eol == (uv_out_pairs % COUNT_W'(row_pairs) == COUNT_W'(row_pairs) - 1))
  else $error("chroma output eol %b at beat %0d", uv_out_eol, uv_out_pairs);

  // The line buffer gets the frame's rows word by word, then one generated
  // row, whose windows it mirrors
  logic [HEIGHT_W:0] lines_live;
  logic lines_done;
  logic [PAIR_W-1:0] lines_column;

  always_ff @(posedge clk) begin
    if (rst || flush || start) begin
      lines_live   <= '0;
      lines_done   <= 1'b0;
      lines_column <= '0;
    end else if (lines_accept) begin
      lines_column <= lines_last ? '0 : lines_column + 1'b1;
      if (lines_first && !lines_gen) lines_live <= lines_live + 1'b1;
      if (lines_last && lines_gen) lines_done <= 1'b1;
    end
  end

  a_lines_column :
  assert property (@(posedge clk) disable iff (rst || flush || start)
      lines_accept |-> lines_addr == lines_column && lines_first == (lines_column == '0) &&
      lines_last == (lines_column == row_pairs - 1'b1))
  else $error("line buffer word at column %0d, expected %0d", lines_addr, lines_column);

  a_lines_live :
  assert property (@(posedge clk) disable iff (rst || flush || start)
      lines_accept && !lines_gen |-> (HEIGHT_W + 1)'(height) > lines_live - (HEIGHT_W + 1)'(!lines_first))
  else $error("line buffer row %0d past the frame's %0d rows", lines_live, height);

  a_lines_gen :
  assert property (@(posedge clk) disable iff (rst || flush || start)
      lines_accept && lines_gen |-> (HEIGHT_W + 1)'(height) == lines_live && !lines_done)
  else $error("generated row after %0d of %0d rows", lines_live, height);

  // Chroma row words are read only after their write in the same frame
  logic [MAX_PAIRS-1:0] written;

  always_ff @(posedge clk) begin
    if (rst || flush || start) begin
      written <= '0;
    end else begin
      if (chroma_write) written[chroma_write_addr] <= 1'b1;
      if (chroma_read) written[chroma_read_addr] <= 1'b0;
    end
  end

  a_chroma_one_access :
  assert property (@(posedge clk) disable iff (rst) !(chroma_write && chroma_read))
  else $error("chroma row written and read in one cycle");

  a_chroma_read_written :
  assert property (@(posedge clk) disable iff (rst || flush)
      chroma_read |-> written[chroma_read_addr])
  else $error("chroma row word %0d read before its write", chroma_read_addr);

  a_chroma_write_read :
  assert property (@(posedge clk) disable iff (rst || flush)
      chroma_write |-> !written[chroma_write_addr])
  else $error("chroma row word %0d written again before its read", chroma_write_addr);

  // Rows back to back, stalls at both ends and corrected words
  c_rows_back_to_back :
  cover property (@(posedge clk) disable iff (rst) take && take_last ##2 take);
  c_output_stall :
  cover property (@(posedge clk) disable iff (rst) filtered && y_out_valid && !y_out_ready);
  c_reference_late :
  cover property (@(posedge clk) disable iff (rst)
      filtered && y_in_valid && !y_ref_valid ##1 y_ref_valid);
  c_chroma_fixed :
  cover property (@(posedge clk) disable iff (rst) chroma_fixed);
  c_chroma_broken :
  cover property (@(posedge clk) disable iff (rst) chroma_broken);

endmodule
