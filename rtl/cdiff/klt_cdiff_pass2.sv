// Horizontal and vertical-class colour differences, red and blue

module klt_cdiff_pass2
  import klt_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst,
    input  logic                                                         en,
    input  cdiff_cfg_t                                                   cfg,
    input  logic                                                         in_valid,
    input  logic                                                         in_sof,
    input  logic                                                         in_eol,
    input  logic                                                         in_lane,
    input  logic       [CD_P2_ROWS-1:0][CD_P2_ROWS-1:0][CD_P2_PIX_W-1:0] in_window,
    output logic                                                         out_valid,
    output logic                                                         out_sof,
    output logic                                                         out_eol,
    output logic       [           1:0][   3*PIX_W-1:0]                  out_data
);

  localparam int unsigned DIFF_W = CD_DIFF_W + 1;
  localparam int unsigned HALF_DIFF_W = PIX_W + 1;
  localparam int unsigned SIDE_W = 3 + PIX_W + CD_P2_PIX_W;
  localparam int unsigned SUM_W = PIX_W + 4;
  localparam int unsigned PIX_MAX = (1 << PIX_W) - 1;

  typedef struct packed {
    logic [CD_DIFF_W-1:0] blue;
    logic [CD_DIFF_W-1:0] red;
    logic [PIX_W-1:0]     green;
  } record_t;

  function automatic logic signed [HALF_DIFF_W-1:0] green_step(logic [PIX_W-1:0] from,
                                                               logic [PIX_W-1:0] to);
    return $signed({1'b0, from}) - $signed({1'b0, to});
  endfunction

  function automatic logic signed [DIFF_W-1:0] step(logic [CD_DIFF_W-1:0] from,
                                                    logic [CD_DIFF_W-1:0] to);
    return DIFF_W'($signed(from)) - DIFF_W'($signed(to));
  endfunction

  // Name the window positions
  logic [PIX_W-1:0] centre;
  record_t up, down, left, right, colour;

  assign centre = in_window[1][1][PIX_W-1:0];
  assign up     = in_window[0][1];
  assign down   = in_window[2][1];
  assign left   = in_window[1][0];
  assign right  = in_window[1][2];
  assign colour = in_lane ? in_window[1][0] : in_window[1][2];

  // Take green steps and difference steps
  logic s1_valid;
  logic [SIDE_W-1:0] s1_side;
  logic signed [HALF_DIFF_W-1:0] s1_north, s1_south, s1_west, s1_east;
  logic signed [DIFF_W-1:0] s1_red_h, s1_red_v, s1_blue_h, s1_blue_v;
  logic [3:0][CD_DIFF_W-1:0] s1_red, s1_blue;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else if (en) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_side   <= {in_sof, in_eol, in_lane, centre, colour};
      s1_north  <= green_step(up.green, centre);
      s1_south  <= green_step(down.green, centre);
      s1_west   <= green_step(left.green, centre);
      s1_east   <= green_step(right.green, centre);
      s1_red_h  <= step(left.red, right.red);
      s1_red_v  <= step(up.red, down.red);
      s1_blue_h <= step(left.blue, right.blue);
      s1_blue_v <= step(up.blue, down.blue);
      s1_red    <= {down.red, up.red, left.red, right.red};
      s1_blue   <= {down.blue, up.blue, left.blue, right.blue};
    end
  end

  // Take magnitudes
  logic s2_valid;
  logic [SIDE_W-1:0] s2_side;
  logic [PIX_W-1:0] s2_north, s2_south, s2_west, s2_east;
  logic [CD_DIFF_W-1:0] s2_red_h, s2_red_v, s2_blue_h, s2_blue_v;
  logic [3:0][CD_DIFF_W-1:0] s2_red, s2_blue;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else if (en) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s2_side   <= s1_side;
      s2_north  <= s1_north[HALF_DIFF_W-1] ? PIX_W'(-s1_north) : PIX_W'(s1_north);
      s2_south  <= s1_south[HALF_DIFF_W-1] ? PIX_W'(-s1_south) : PIX_W'(s1_south);
      s2_west   <= s1_west[HALF_DIFF_W-1] ? PIX_W'(-s1_west) : PIX_W'(s1_west);
      s2_east   <= s1_east[HALF_DIFF_W-1] ? PIX_W'(-s1_east) : PIX_W'(s1_east);
      s2_red_h  <= s1_red_h[DIFF_W-1] ? CD_DIFF_W'(-s1_red_h) : CD_DIFF_W'(s1_red_h);
      s2_red_v  <= s1_red_v[DIFF_W-1] ? CD_DIFF_W'(-s1_red_v) : CD_DIFF_W'(s1_red_v);
      s2_blue_h <= s1_blue_h[DIFF_W-1] ? CD_DIFF_W'(-s1_blue_h) : CD_DIFF_W'(s1_blue_h);
      s2_blue_v <= s1_blue_v[DIFF_W-1] ? CD_DIFF_W'(-s1_blue_v) : CD_DIFF_W'(s1_blue_v);
      s2_red    <= s1_red;
      s2_blue   <= s1_blue;
    end
  end

  // Sum the direction strengths
  logic s3_valid;
  logic [SIDE_W-1:0] s3_side;
  logic [PIX_W-1:0] s3_north, s3_south, s3_west, s3_east;
  logic [CD_STRENGTH_W-1:0] s3_red_h, s3_red_v, s3_blue_h, s3_blue_v;
  logic [3:0][CD_DIFF_W-1:0] s3_red, s3_blue;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else if (en) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_side   <= s2_side;
      s3_north  <= s2_north;
      s3_south  <= s2_south;
      s3_west   <= s2_west;
      s3_east   <= s2_east;
      s3_red_h  <= CD_STRENGTH_W'(s2_west) + CD_STRENGTH_W'(s2_east) + CD_STRENGTH_W'(s2_red_h);
      s3_red_v  <= CD_STRENGTH_W'(s2_north) + CD_STRENGTH_W'(s2_south) + CD_STRENGTH_W'(s2_red_v);
      s3_blue_h <= CD_STRENGTH_W'(s2_west) + CD_STRENGTH_W'(s2_east) + CD_STRENGTH_W'(s2_blue_h);
      s3_blue_v <= CD_STRENGTH_W'(s2_north) + CD_STRENGTH_W'(s2_south) + CD_STRENGTH_W'(s2_blue_v);
      s3_red    <= s2_red;
      s3_blue   <= s2_blue;
    end
  end

  // Estimate both differences
  logic [CD_TOTAL_W-1:0] total_red, total_blue;
  logic red_valid, blue_valid;
  logic [CD_DIFF_W-1:0] red_value, blue_value;
  logic [2:0] red_case, blue_case;
  logic [SIDE_W-1:0] est_side;
  logic unused_side;

  assign total_red  = CD_TOTAL_W'(s3_red_h) + CD_TOTAL_W'(s3_red_v);
  assign total_blue = CD_TOTAL_W'(s3_blue_h) + CD_TOTAL_W'(s3_blue_v);

  klt_cdiff_estimate #(
      .SIDE_W(SIDE_W)
  ) u_red (
      .clk       (clk),
      .rst       (rst),
      .en        (en),
      .cfg       (cfg),
      .cfg_load  (!s3_valid),
      .in_valid  (s3_valid),
      .strength_a(s3_red_h),
      .strength_b(s3_red_v),
      .total     (total_red),
      .half_a1   (CD_HALF_W'(s3_east)),
      .half_a2   (CD_HALF_W'(s3_west)),
      .half_b1   (CD_HALF_W'(s3_north)),
      .half_b2   (CD_HALF_W'(s3_south)),
      .value_a1  (s3_red[0]),
      .value_a2  (s3_red[1]),
      .value_b1  (s3_red[2]),
      .value_b2  (s3_red[3]),
      .in_side   (s3_side),
      .out_valid (red_valid),
      .out_value (red_value),
      .out_case  (red_case),
      .out_side  (est_side)
  );

  // Load the blue thresholds only while the last two stages hold no pair.
  // The red estimate sees the same pairs, and a load condition equal to its
  // own would let synthesis merge the two threshold registers.
  klt_cdiff_estimate #(
      .SIDE_W(1)
  ) u_blue (
      .clk       (clk),
      .rst       (rst),
      .en        (en),
      .cfg       (cfg),
      .cfg_load  (!s2_valid && !s3_valid),
      .in_valid  (s3_valid),
      .strength_a(s3_blue_h),
      .strength_b(s3_blue_v),
      .total     (total_blue),
      .half_a1   (CD_HALF_W'(s3_east)),
      .half_a2   (CD_HALF_W'(s3_west)),
      .half_b1   (CD_HALF_W'(s3_north)),
      .half_b2   (CD_HALF_W'(s3_south)),
      .value_a1  (s3_blue[0]),
      .value_a2  (s3_blue[1]),
      .value_b1  (s3_blue[2]),
      .value_b2  (s3_blue[3]),
      .in_side   (1'b0),
      .out_valid (blue_valid),
      .out_value (blue_value),
      .out_case  (blue_case),
      .out_side  (unused_side)
  );

  // Add the differences to green and clamp
  function automatic logic [PIX_W-1:0] rebuild(logic [PIX_W-1:0] green,
                                               logic [CD_DIFF_W-1:0] difference);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({4'b0, green}) + SUM_W'($signed(difference));
    if (sum < 0) return '0;
    if (sum > $signed(SUM_W'(PIX_MAX))) return PIX_W'(PIX_MAX);
    return PIX_W'(sum);
  endfunction

  logic e_sof;
  logic e_eol;
  logic e_lane;
  logic [PIX_W-1:0] e_green;
  record_t e_colour;
  logic [3*PIX_W-1:0] green_pixel;
  logic [3*PIX_W-1:0] colour_pixel;

  assign {e_sof, e_eol, e_lane, e_green, e_colour} = est_side;
  assign green_pixel = {rebuild(e_green, blue_value), e_green, rebuild(e_green, red_value)};
  assign colour_pixel = {
    rebuild(e_colour.green, e_colour.blue), e_colour.green, rebuild(e_colour.green, e_colour.red)
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= red_valid && blue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_sof  <= e_sof;
      out_eol  <= e_eol;
      out_data <= e_lane ? {green_pixel, colour_pixel} : {colour_pixel, green_pixel};
    end
  end

endmodule
