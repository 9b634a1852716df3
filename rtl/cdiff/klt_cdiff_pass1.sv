// Diagonal-class colour differences

module klt_cdiff_pass1
  import klt_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst,
    input  logic                                                            en,
    input  cdiff_cfg_t                                                      cfg,
    input  logic                                                            in_valid,
    input  logic                                                            in_gen,
    input  logic                                                            in_first,
    input  logic                                                            in_last,
    input  logic                                                            in_lane,
    input  logic                                                            in_red,
    input  logic       [   CD_P1_ROWS-1:0][CD_P1_ROWS-1:0][CD_P1_PIX_W-1:0] in_window,
    output logic                                                            out_valid,
    output logic                                                            out_gen,
    output logic                                                            out_first,
    output logic                                                            out_last,
    output logic       [2*CD_P2_PIX_W-1:0]                                  out_data
);

  localparam int unsigned CENTRE = CD_P1_ROWS / 2;
  localparam int unsigned SECOND_W = PIX_W + 3;
  localparam int unsigned SIDE_W = 5 + 2 * PIX_W + CD_DIFF_W;

  // Split samples and greens
  logic signed [SECOND_W-1:0] sample[CD_P1_ROWS][CD_P1_ROWS];
  logic signed [SECOND_W-1:0] green [CD_P1_ROWS][CD_P1_ROWS];

  always_comb begin
    for (int row = 0; row < CD_P1_ROWS; row++) begin
      for (int col = 0; col < CD_P1_ROWS; col++) begin
        sample[row][col] = SECOND_W'({1'b0, in_window[row][col][PIX_W-1:0]});
        green[row][col]  = SECOND_W'({1'b0, in_window[row][col][2*PIX_W-1:PIX_W]});
      end
    end
  end

  function automatic int at(int offset);
    return CENTRE + offset;
  endfunction

  function automatic logic signed [SECOND_W-1:0] second(logic signed [SECOND_W-1:0] outer,
                                                        logic signed [SECOND_W-1:0] middle,
                                                        logic signed [SECOND_W-1:0] inner);
    return outer - (middle <<< 1) + inner;
  endfunction

  function automatic logic [SECOND_W-2:0] magnitude(logic signed [SECOND_W-1:0] value);
    return value[SECOND_W-1] ? (SECOND_W - 1)'(-value) : (SECOND_W - 1)'(value);
  endfunction

  // Take first and second differences
  logic s1_valid;
  logic [SIDE_W-1:0] s1_side;
  logic signed [SECOND_W-1:0] s1_ne, s1_sw, s1_nw, s1_se;
  logic signed [SECOND_W-1:0] s1_cr, s1_cf, s1_ch, s1_cv;
  logic signed [SECOND_W-1:0] s1_gh0, s1_gh1, s1_gh2, s1_gv0, s1_gv1, s1_gv2;
  logic signed [CD_DIFF_W-1:0] s1_q_ne, s1_q_sw, s1_q_nw, s1_q_se;
  logic [PIX_W-1:0] other_green;
  logic signed [SECOND_W-1:0] centre_p;
  logic signed [SECOND_W-1:0] centre_g;

  assign other_green = in_lane ? in_window[CENTRE][CENTRE-1][2*PIX_W-1:PIX_W]
                               : in_window[CENTRE][CENTRE+1][2*PIX_W-1:PIX_W];
  assign centre_p = sample[at(0)][at(0)];
  assign centre_g = green[at(0)][at(0)];

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else if (en) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_side <= {
        in_gen,
        in_first,
        in_last,
        in_lane,
        in_red,
        centre_g[PIX_W-1:0],
        CD_DIFF_W'(centre_p - centre_g),
        other_green
      };

      s1_ne <= second(sample[at(-3)][at(3)], sample[at(-1)][at(1)], sample[at(1)][at(-1)]);
      s1_sw <= second(sample[at(3)][at(-3)], sample[at(1)][at(-1)], sample[at(-1)][at(1)]);
      s1_nw <= second(sample[at(-3)][at(-3)], sample[at(-1)][at(-1)], sample[at(1)][at(1)]);
      s1_se <= second(sample[at(3)][at(3)], sample[at(1)][at(1)], sample[at(-1)][at(-1)]);

      s1_cr <= second(sample[at(-2)][at(2)], centre_p, sample[at(2)][at(-2)]);
      s1_cf <= second(sample[at(-2)][at(-2)], centre_p, sample[at(2)][at(2)]);
      s1_ch <= second(sample[at(0)][at(-2)], centre_p, sample[at(0)][at(2)]);
      s1_cv <= second(sample[at(-2)][at(0)], centre_p, sample[at(2)][at(0)]);

      s1_gh0 <= green[at(0)][at(-2)] - centre_g;
      s1_gh1 <= green[at(0)][at(-1)] - green[at(0)][at(1)];
      s1_gh2 <= centre_g - green[at(0)][at(2)];
      s1_gv0 <= green[at(-2)][at(0)] - centre_g;
      s1_gv1 <= green[at(-1)][at(0)] - green[at(1)][at(0)];
      s1_gv2 <= centre_g - green[at(2)][at(0)];

      s1_q_ne <= CD_DIFF_W'(sample[at(-1)][at(1)] - green[at(-1)][at(1)]);
      s1_q_sw <= CD_DIFF_W'(sample[at(1)][at(-1)] - green[at(1)][at(-1)]);
      s1_q_nw <= CD_DIFF_W'(sample[at(-1)][at(-1)] - green[at(-1)][at(-1)]);
      s1_q_se <= CD_DIFF_W'(sample[at(1)][at(1)] - green[at(1)][at(1)]);
    end
  end

  // Take magnitudes
  localparam int unsigned MAG_W = SECOND_W - 1;

  logic s2_valid;
  logic [SIDE_W-1:0] s2_side;
  logic [MAG_W-1:0] s2_ne, s2_sw, s2_nw, s2_se;
  logic [MAG_W-1:0] s2_cr, s2_cf, s2_ch, s2_cv;
  logic [MAG_W-1:0] s2_gh0, s2_gh1, s2_gh2, s2_gv0, s2_gv1, s2_gv2;
  logic [3:0][CD_DIFF_W-1:0] s2_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else if (en) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s2_side <= s1_side;
      s2_ne   <= magnitude(s1_ne);
      s2_sw   <= magnitude(s1_sw);
      s2_nw   <= magnitude(s1_nw);
      s2_se   <= magnitude(s1_se);
      s2_cr   <= magnitude(s1_cr);
      s2_cf   <= magnitude(s1_cf);
      s2_ch   <= magnitude(s1_ch);
      s2_cv   <= magnitude(s1_cv);
      s2_gh0  <= magnitude(s1_gh0);
      s2_gh1  <= magnitude(s1_gh1);
      s2_gh2  <= magnitude(s1_gh2);
      s2_gv0  <= magnitude(s1_gv0);
      s2_gv1  <= magnitude(s1_gv1);
      s2_gv2  <= magnitude(s1_gv2);
      s2_q    <= {s1_q_se, s1_q_nw, s1_q_sw, s1_q_ne};
    end
  end

  // Sum the diagonal and green strengths
  logic s3_valid;
  logic [SIDE_W-1:0] s3_side;
  logic [CD_STRENGTH_W-1:0] s3_rising, s3_falling, s3_green_h, s3_green_v;
  logic [MAG_W-1:0] s3_ch, s3_cv;
  logic [MAG_W-1:0] s3_ne, s3_sw, s3_nw, s3_se;
  logic [3:0][CD_DIFF_W-1:0] s3_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else if (en) begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_side    <= s2_side;
      s3_rising  <= CD_STRENGTH_W'(s2_cr) + CD_STRENGTH_W'(s2_ne) + CD_STRENGTH_W'(s2_sw);
      s3_falling <= CD_STRENGTH_W'(s2_cf) + CD_STRENGTH_W'(s2_nw) + CD_STRENGTH_W'(s2_se);
      s3_green_h <= CD_STRENGTH_W'(s2_gh0) + CD_STRENGTH_W'(s2_gh1) + CD_STRENGTH_W'(s2_gh2);
      s3_green_v <= CD_STRENGTH_W'(s2_gv0) + CD_STRENGTH_W'(s2_gv1) + CD_STRENGTH_W'(s2_gv2);
      s3_ch      <= s2_ch;
      s3_cv      <= s2_cv;
      s3_ne      <= s2_ne;
      s3_sw      <= s2_sw;
      s3_nw      <= s2_nw;
      s3_se      <= s2_se;
      s3_q       <= s2_q;
    end
  end

  // Add the axial strengths
  logic s4_valid;
  logic [SIDE_W-1:0] s4_side;
  logic [CD_STRENGTH_W-1:0] s4_rising, s4_falling, s4_axial_h, s4_axial_v;
  logic [CD_STRENGTH_W:0] s4_diagonal;
  logic [MAG_W-1:0] s4_ne, s4_sw, s4_nw, s4_se;
  logic [3:0][CD_DIFF_W-1:0] s4_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s4_valid <= 1'b0;
    end else if (en) begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s4_side     <= s3_side;
      s4_rising   <= s3_rising;
      s4_falling  <= s3_falling;
      s4_axial_h  <= s3_green_h + CD_STRENGTH_W'(s3_ch);
      s4_axial_v  <= s3_green_v + CD_STRENGTH_W'(s3_cv);
      s4_diagonal <= (CD_STRENGTH_W + 1)'(s3_rising) + (CD_STRENGTH_W + 1)'(s3_falling);
      s4_ne       <= s3_ne;
      s4_sw       <= s3_sw;
      s4_nw       <= s3_nw;
      s4_se       <= s3_se;
      s4_q        <= s3_q;
    end
  end

  // Add up the total
  logic s5_valid;
  logic [SIDE_W-1:0] s5_side;
  logic [CD_STRENGTH_W-1:0] s5_rising, s5_falling;
  logic [CD_TOTAL_W-1:0] s5_total;
  logic [MAG_W-1:0] s5_ne, s5_sw, s5_nw, s5_se;
  logic [3:0][CD_DIFF_W-1:0] s5_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      s5_valid <= 1'b0;
    end else if (en) begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s5_side    <= s4_side;
      s5_rising  <= s4_rising;
      s5_falling <= s4_falling;
      s5_total   <= CD_TOTAL_W'(s4_diagonal) + CD_TOTAL_W'(s4_axial_h) + CD_TOTAL_W'(s4_axial_v);
      s5_ne      <= s4_ne;
      s5_sw      <= s4_sw;
      s5_nw      <= s4_nw;
      s5_se      <= s4_se;
      s5_q       <= s4_q;
    end
  end

  // Estimate the other colour's difference
  logic est_valid;
  logic [CD_DIFF_W-1:0] est_value;
  logic [2:0] est_case;
  logic [SIDE_W-1:0] est_side;

  klt_cdiff_estimate #(
      .SIDE_W(SIDE_W)
  ) u_estimate (
      .clk       (clk),
      .rst       (rst),
      .en        (en),
      .cfg       (cfg),
      .cfg_load  (!s5_valid),
      .in_valid  (s5_valid),
      .strength_a(s5_rising),
      .strength_b(s5_falling),
      .total     (s5_total),
      .half_a1   (CD_HALF_W'(s5_ne)),
      .half_a2   (CD_HALF_W'(s5_sw)),
      .half_b1   (CD_HALF_W'(s5_nw)),
      .half_b2   (CD_HALF_W'(s5_se)),
      .value_a1  (s5_q[0]),
      .value_a2  (s5_q[1]),
      .value_b1  (s5_q[2]),
      .value_b2  (s5_q[3]),
      .in_side   (s5_side),
      .out_valid (est_valid),
      .out_value (est_value),
      .out_case  (est_case),
      .out_side  (est_side)
  );

  // Pack the two records
  logic e_gen;
  logic e_first;
  logic e_last;
  logic e_lane;
  logic e_red;
  logic [PIX_W-1:0] e_green;
  logic [CD_DIFF_W-1:0] e_known;
  logic [PIX_W-1:0] e_other_green;
  logic [CD_P2_PIX_W-1:0] colour_record;
  logic [CD_P2_PIX_W-1:0] green_record;

  assign {e_gen, e_first, e_last, e_lane, e_red, e_green, e_known, e_other_green} = est_side;
  assign colour_record = e_red ? {est_value, e_known, e_green} : {e_known, est_value, e_green};
  assign green_record = {{(2 * CD_DIFF_W) {1'b0}}, e_other_green};

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= est_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_gen   <= e_gen;
      out_first <= e_first;
      out_last  <= e_last;
      out_data  <= e_lane ? {colour_record, green_record} : {green_record, colour_record};
    end
  end

endmodule
