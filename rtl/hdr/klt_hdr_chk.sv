// Merge unit assertions

module klt_hdr_chk
  import klt_pkg::*;
#(
    parameter int unsigned LATENCY = 14
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       flush,
    input logic [             1:0]                    exposures,
    input logic                                       out_valid,
    input logic                                       out_ready,
    input logic                                       out_sof,
    input logic                                       out_eol,
    input logic [     2*LIN_W-1:0]                    out_data,
    input logic                                       idle,
    input logic                                       live,
    input logic                                       beat_last,
    input logic [STORE_DATA_W-1:0]                    beat_data,
    input logic                                       store_write,
    input logic                                       store_read,
    input logic [ STORE_BANKS-1:0]                    bank_write,
    input logic [ STORE_BANKS-1:0]                    bank_read,
    input logic [ STORE_BANKS-1:0]                    marked,
    input logic [     LATENCY-1:0]                    pipe_valid,
    input logic [   HDR_STEPS-1:0][HDR_WEIGHT_FRAC:0] weight,
    input logic [   HDR_STEPS-1:0][              1:0] clip_taken,
    input logic [      CORR_W-1:0]                    corrected,
    input logic                                       uncorrectable
);

  localparam int unsigned DEPTH = 32;

  // Pipeline slots of the weights and of the clip stage of each step
  localparam int unsigned WEIGHT_SLOT = 6;
  localparam int unsigned FIRST_CLIP_SLOT = 8;
  localparam int unsigned SECOND_CLIP_SLOT = 12;
  localparam logic [HDR_WEIGHT_FRAC:0] WEIGHT_ONE = 1 << HDR_WEIGHT_FRAC;

  logic [STORE_BANKS-1:0] needed;
  logic [STORE_DATA_W-1:0] passed[DEPTH];
  logic [$clog2(DEPTH)-1:0] head;
  logic [$clog2(DEPTH)-1:0] tail;
  int in_flight;
  logic out_take;
  logic bank_clash;
  logic [2*LIN_W-1:0] passed_wide;

  assign out_take = out_valid && out_ready;
  assign needed   = (exposures == 2'd3) ? 4'b1111 : 4'b0011;

  // Hold the last-exposure beats in flight
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_flight <= 0;
      head <= '0;
      tail <= '0;
    end else begin
      in_flight <= in_flight + int'(live && beat_last) - int'(out_take);
      if (live && beat_last) begin
        passed[tail] <= beat_data;
        tail <= tail + 1'b1;
      end
      if (out_take) begin
        head <= head + 1'b1;
      end
    end
  end

  assign passed_wide = {
    LIN_W'(passed[head][STORE_DATA_W-1:RAW_W]), LIN_W'(passed[head][RAW_W-1:0])
  };

  // Output holds until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst || flush)
      !rst && out_valid && !out_ready && !flush |=> out_valid && $stable(
      {out_sof, out_eol, out_data}
  ))
  else $error("merge output changed before ready");

  // One output pair per last-exposure beat
  a_one_out :
  assert property (@(posedge clk) disable iff (rst || flush) !rst && out_take |-> in_flight > 0)
  else $error("merge output pair without a last-exposure beat");

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst || flush) !rst |-> in_flight <= DEPTH - 2)
  else $error("merge unit holds %0d beats", in_flight);

  a_idle :
  assert property (@(posedge clk) disable iff (rst || flush) !rst && idle |-> in_flight == 0 && !out_valid)
  else $error("merge unit idle with %0d beats inside", in_flight);

  // One exposure passes through unchanged
  a_pass :
  assert property (@(posedge clk) disable iff (rst || flush)
      !rst && out_take && exposures <= 2'd1 |-> out_data == passed_wide)
  else $error("merge output %h with one exposure, input %h", out_data, passed_wide);

  // One access per bank
  assign bank_clash = (store_write && store_read) || (bank_write & (bank_write - 1'b1)) != '0 ||
      (bank_write & bank_read) != '0;

  a_bank_access :
  assert property (@(posedge clk) disable iff (rst) !rst |-> !bank_clash)
  else $error("stagger store bank accessed twice in a cycle");

  // Every word read has been written in this frame
  a_read_marked :
  assert property (@(posedge clk) disable iff (rst) !rst && store_read |-> (needed & ~marked) == '0)
  else $error("stagger store read of an unwritten word, marks %b", marked);

  // Exposure counts
  c_two :
  cover property (@(posedge clk) disable iff (rst) out_take && exposures == 2'd2);
  c_three :
  cover property (@(posedge clk) disable iff (rst) out_take && exposures == 2'd3);

  // Blend band and clip bound of each step
  c_band_first :
  cover property (@(posedge clk) disable iff (rst)
      pipe_valid[WEIGHT_SLOT] && weight[0] != '0 && weight[0] < WEIGHT_ONE);
  c_band_second :
  cover property (@(posedge clk) disable iff (rst)
      pipe_valid[WEIGHT_SLOT] && weight[1] != '0 && weight[1] < WEIGHT_ONE);
  c_clip_first :
  cover property (@(posedge clk) disable iff (rst) pipe_valid[FIRST_CLIP_SLOT] && clip_taken[0] != '0);
  c_clip_second :
  cover property (@(posedge clk) disable iff (rst) pipe_valid[SECOND_CLIP_SLOT] && clip_taken[1] != '0);

  // Store errors
  c_corrected :
  cover property (@(posedge clk) disable iff (rst) corrected != '0);
  c_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) uncorrectable);

  // Every bank written and read
  c_write_bank0 :
  cover property (@(posedge clk) disable iff (rst) bank_write[0]);
  c_read_bank0 :
  cover property (@(posedge clk) disable iff (rst) bank_read[0]);
  c_write_bank1 :
  cover property (@(posedge clk) disable iff (rst) bank_write[1]);
  c_read_bank1 :
  cover property (@(posedge clk) disable iff (rst) bank_read[1]);
  c_write_bank2 :
  cover property (@(posedge clk) disable iff (rst) bank_write[2]);
  c_read_bank2 :
  cover property (@(posedge clk) disable iff (rst) bank_read[2]);
  c_write_bank3 :
  cover property (@(posedge clk) disable iff (rst) bank_write[3]);
  c_read_bank3 :
  cover property (@(posedge clk) disable iff (rst) bank_read[3]);

endmodule
