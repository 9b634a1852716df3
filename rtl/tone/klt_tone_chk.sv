// Tone unit checker

module klt_tone_chk
  import klt_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst,
    input logic                                            flush,
    input logic        [        WIDTH_W-1:0]               width,
    input logic        [       HEIGHT_W-1:0]               height,
    input logic        [TONE_STRENGTH_W-1:0]               strength,
    input logic                                            idle,
    input logic                                            in_valid,
    input logic                                            in_ready,
    input logic                                            in_sof,
    input logic                                            out_valid,
    input logic                                            out_ready,
    input logic                                            out_sof,
    input logic                                            out_eol,
    input logic        [                1:0][   PIX_W-1:0] out_data,
    input logic                                            en,
    input logic                                            take,
    input logic                                            take_eol,
    input logic                                            frame_start,
    input logic        [                1:0]               ram_access,
    input logic        [                1:0]               ram_write,
    input logic        [                1:0][  PAIR_W-1:0] ram_addr,
    input logic        [                1:0][HEIGHT_W-1:0] ram_row,
    input logic        [                1:0]               row_flag,
    input logic                                            row_first,
    input logic                                            gain_valid,
    input logic signed [    TONE_GAIN_W-1:0]               log_gain,
    input logic                                            distance_valid,
    input logic        [                3:0][TONE_LOG_W:0] distance,
    input logic                                            clip_valid,
    input logic        [                1:0]               clipped,
    input logic        [                1:0]               read_pending,
    input logic        [                1:0]               read_corrected,
    input logic        [                1:0]               read_uncorrectable
);

  logic [23:0] in_pairs;
  logic [23:0] out_pairs;
  logic [23:0] frame_pairs;
  logic [PAIR_W-1:0] row_pairs;
  logic in_take;
  logic out_take;
  logic [1:0][MAX_PAIRS-1:0] stored;

  assign in_take = in_valid && in_ready;
  assign out_take = out_valid && out_ready;
  assign row_pairs = PAIR_W'(width >> 1);
  assign frame_pairs = 24'(width >> 1) * 24'(height);

  // Count pairs in and out of the frame in flight
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_pairs  <= '0;
      out_pairs <= '0;
    end else begin
      if (in_take) in_pairs <= in_sof ? 24'd1 : in_pairs + 1'b1;
      if (out_take) out_pairs <= (out_pairs + 1'b1 == frame_pairs) ? '0 : out_pairs + 1'b1;
    end
  end

  // Track the words that wait for their read in each RAM
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      stored <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (en && ram_access[index]) begin
          stored[index][ram_addr[index]] <= ram_write[index];
        end
      end
      if (en && row_first) begin
        stored[1] <= '0;
      end
    end
  end

  // Note the row and frame that wrote each word. RAM 0 counts frames at the
  // input beat and RAM 1 when a frame's first beat reaches its stage, both
  // from the beat that starts the frame.
  logic [1:0][7:0] frame_tag;
  logic [1:0][7:0] access_tag;
  logic [HEIGHT_W-1:0] written_row[2][MAX_PAIRS];
  logic [7:0] written_tag[2][MAX_PAIRS];

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      frame_tag <= '0;
    end else begin
      if (frame_start) frame_tag[0] <= frame_tag[0] + 1'b1;
      if (en && row_first) frame_tag[1] <= frame_tag[1] + 1'b1;
    end
  end

  assign access_tag[0] = frame_tag[0] + 8'(frame_start);
  assign access_tag[1] = frame_tag[1] + 8'(en && row_first);

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (!rst && en && ram_access[index] && ram_write[index]) begin
        written_row[index][ram_addr[index]] <= ram_row[index];
        written_tag[index][ram_addr[index]] <= access_tag[index];
      end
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
  else $error("tone output changed before ready");

  // One output pair per input pair, in rows of the frame
  a_out_sof :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_take |-> out_sof == (out_pairs == '0))
  else $error("tone SOF after %0d pairs of %0d", out_pairs, frame_pairs);

  a_out_eol :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_take |-> out_eol == (PAIR_W'(out_pairs % 24'(row_pairs)) == row_pairs - 1'b1))
  else $error("tone EOL at pair %0d of a row of %0d", out_pairs, row_pairs);

  a_out_after_in :
  assert property (@(posedge clk) disable iff (rst || flush)
      out_take |-> out_pairs < in_pairs || in_pairs == '0)
  else $error("tone output pair %0d without its input pair", out_pairs);

  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !out_valid)
  else $error("tone output while idle");

  // RAM accesses only on a moving pipeline, and reads only of stored rows
  a_ram_enable :
  assert property (@(posedge clk) disable iff (rst) ram_access != '0 |-> en)
  else $error("tone line buffer accessed on a stall");

  for (genvar index = 0; index < 2; index++) begin : g_ram
    a_read_flag :
    assert property (@(posedge clk) disable iff (rst || flush)
        ram_access[index] && !ram_write[index] |-> row_flag[index])
    else $error("tone RAM %0d read without a row of this frame", index);

    a_read_after_write :
    assert property (@(posedge clk) disable iff (rst || flush)
        en && ram_access[index] && !ram_write[index] |-> stored[index][ram_addr[index]])
    else $error("tone RAM %0d word %0d read before its write", index, ram_addr[index]);

    a_write_after_read :
    assert property (@(posedge clk) disable iff (rst || flush)
        en && ram_access[index] && ram_write[index] |-> !stored[index][ram_addr[index]])
    else $error("tone RAM %0d word %0d written before its read", index, ram_addr[index]);

    a_read_row_above :
    assert property (@(posedge clk) disable iff (rst || flush)
        en && ram_access[index] && !ram_write[index] |->
        written_row[index][ram_addr[index]] + 1'b1 == ram_row[index] &&
        written_tag[index][ram_addr[index]] == access_tag[index])
    else
      $error(
          "tone RAM %0d word %0d read by row %0d holds row %0d of another frame or row",
          index,
          $sampled(
              ram_addr[index]
          ),
          $sampled(
              ram_row[index]
          ),
          $sampled(
              written_row[index][ram_addr[index]]
          )
      );

    c_corrected :
    cover property (@(posedge clk) disable iff (rst) en && read_pending[index] && read_corrected[index]);
    c_uncorrectable :
    cover property (@(posedge clk) disable iff (rst)
        en && read_pending[index] && read_uncorrectable[index]);
  end

  // Gain 1.0 at strength 0
  a_unity :
  assert property (@(posedge clk) disable iff (rst) gain_valid && strength == '0 |-> log_gain == '0)
  else $error("tone gain %0d at strength 0", log_gain);

  // Range weights from both ends of the table
  c_range_first :
  cover property (@(posedge clk) disable iff (rst)
      distance_valid && (distance[0] < 4096 || distance[3] < 4096));
  c_range_last :
  cover property (@(posedge clk) disable iff (rst)
      distance_valid && (distance[0] >= 65536 || distance[3] >= 65536));

  // Gains at both limits and a pixel clipped
  c_boost_limit :
  cover property (@(posedge clk) disable iff (rst) gain_valid && log_gain == 16'sd16384);
  c_cut_limit :
  cover property (@(posedge clk) disable iff (rst) gain_valid && log_gain == -16'sd16384);
  c_clipped :
  cover property (@(posedge clk) disable iff (rst) en && clip_valid && clipped != '0);

  // Back-to-back lines
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) take && take_eol ##1 take);

endmodule
