// Noise filter 3x3 motion

module klt_tnr_motion
  import klt_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 1
) (
    input  logic                                              clk,
    input  logic                                              rst,
    input  logic                                              en,
    input  logic                                              in_valid,
    input  logic                                              in_tail,
    input  logic                                              in_first,
    input  logic [          2:0][             1:0][YUV_W-1:0] current,
    input  logic [          2:0][             1:0][YUV_W-1:0] prior,
    input  logic [PAYLOAD_W-1:0]                              in_payload,
    output logic                                              out_valid,
    output logic [          1:0][TNR_MOTION_W-1:0]            motion,
    output logic [PAYLOAD_W-1:0]                              out_payload,
    output logic                                              busy
);

  localparam int unsigned DIFF_W = YUV_W + 1;
  localparam int unsigned SUM_W = YUV_W + 2;

  // Column sums of absolute differences over the three rows
  logic                            valid3;
  logic                            tail3;
  logic                            first3;
  logic [          1:0][SUM_W-1:0] sum3;
  logic [PAYLOAD_W-1:0]            payload3;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid3 <= 1'b0;
    end else if (en) begin
      valid3 <= in_valid || in_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < 2; lane++) begin
        logic [SUM_W-1:0] total;
        total = '0;
        for (int row = 0; row < 3; row++) begin
          logic signed [DIFF_W-1:0] diff;
          diff = $signed({1'b0, current[row][lane]}) - $signed({1'b0, prior[row][lane]});
          total += SUM_W'(diff < 0 ? -diff : diff);
        end
        sum3[lane] <= total;
      end
      tail3    <= in_tail;
      first3   <= in_first;
      payload3 <= in_payload;
    end
  end

  // Hold each word until the next one brings its right-hand column
  logic                            held_valid;
  logic                            held_first;
  logic [          1:0][SUM_W-1:0] held_sum;
  logic [PAYLOAD_W-1:0]            held_payload;
  logic [    SUM_W-1:0]            left_sum;
  logic [    SUM_W-1:0]            left_column;
  logic [    SUM_W-1:0]            right_column;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= 1'b0;
    end else if (en && valid3) begin
      held_valid <= !tail3;
    end
  end

  always_ff @(posedge clk) begin
    if (en && valid3) begin
      held_first   <= first3;
      held_sum     <= sum3;
      held_payload <= payload3;
      left_sum     <= held_sum[1];
    end
  end

  // Mirror column -1 to column 1 and column W to column W - 2
  assign left_column  = held_first ? held_sum[1] : left_sum;
  assign right_column = tail3 ? held_sum[0] : sum3[0];

  // Sum the three columns around each pixel
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= valid3 && held_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      motion[0] <= TNR_MOTION_W'(left_column) + TNR_MOTION_W'(held_sum[0]) +
          TNR_MOTION_W'(held_sum[1]);
      motion[1] <= TNR_MOTION_W'(held_sum[0]) + TNR_MOTION_W'(held_sum[1]) +
          TNR_MOTION_W'(right_column);
      out_payload <= held_payload;
    end
  end

  assign busy = valid3 || held_valid || out_valid;

endmodule
