// Colour correction, gamma, YCbCr and 4:2:0

module klt_color
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  color_cfg_t       cfg,
           klt_frame_if.unit frame,
           klt_tbl_if.slave  tbl,
           klt_pix_if.snk    in,
           klt_pix_if.src    y_out,
           klt_pix_if.src    uv_out,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned LANES = 2;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned IN_W = CHANNELS * PIX_W;
  localparam int unsigned SKID_W = 2 + LANES * IN_W;
  localparam int unsigned PRODUCT_W = CCM_W + PIX_W + 1;
  localparam int unsigned SPLIT = PIX_W / 2;
  localparam int unsigned COEF_SPLIT = CCM_W / 2;
  localparam int unsigned PARTIAL_W = COEF_SPLIT + (PIX_W - SPLIT);
  localparam int unsigned ACC_W = 32;
  localparam int unsigned YCC_COEF_W = 16;
  localparam int unsigned YCC_PRODUCT_W = YCC_COEF_W + GAMMA_W + 1;
  localparam int unsigned ROW_WORD_W = 2 * CHROMA_SUM_W;
  localparam int unsigned ROW_CODE_W = ROW_WORD_W + RAM_CHECK_W;
  localparam int unsigned PAIR_ADDR_W = $clog2(MAX_PAIRS);
  localparam int unsigned LAST_STAGE = 14;
  localparam logic [PIX_W-1:0] PIX_MAX = '1;
  localparam logic [YUV_W-1:0] YUV_MAX = '1;
  localparam int signed CHROMA_ZERO = 512;

  typedef logic signed [YCC_COEF_W-1:0] ycc_coef_t;
  typedef ycc_coef_t [CHANNELS-1:0][CHANNELS-1:0] ycc_matrix_t;

  // BT.709 sets, listed from row 2 (Cr) down to row 0 (Y), column 2 (B') first
  localparam ycc_matrix_t YCC_FULL = '{
      '{-16'sd751, -16'sd7435, 16'sd8186},
      '{16'sd8186, -16'sd6310, -16'sd1876},
      '{16'sd1182, 16'sd11709, 16'sd3481}
  };
  localparam ycc_matrix_t YCC_LIMITED = '{
      '{-16'sd657, -16'sd6513, 16'sd7170},
      '{16'sd7170, -16'sd5527, -16'sd1643},
      '{16'sd1012, 16'sd10027, 16'sd2981}
  };

  typedef struct packed {
    logic                   sof;
    logic                   eol;
    logic                   odd;
    logic                   uv_sof;
    logic [PAIR_ADDR_W-1:0] pair;
  } tag_t;

  logic                                           step;
  logic [LAST_STAGE-1:1]                          valid;
  tag_t                                           tag        [LAST_STAGE];

  // Input skid buffer
  logic                                           skid_valid;
  logic                                           skid_ready;
  logic [    SKID_W-1:0]                          skid_data;
  logic                                           skid_sof;
  logic                                           skid_eol;
  logic [     LANES-1:0][CHANNELS-1:0][PIX_W-1:0] skid_rgb;
  logic                                           take;

  klt_skid #(
      .WIDTH(SKID_W)
  ) u_skid (
      .clk      (clk),
      .rst      (rst || frame.flush),
      .in_valid (in.valid),
      .in_ready (in.ready),
      .in_data  ({in.sof, in.eol, in.data}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_data)
  );

  assign {skid_sof, skid_eol, skid_rgb} = skid_data;
  assign take = skid_valid && step && !(skid_sof && !tbl.table_ready);
  assign skid_ready = take;

  // Count rows and pairs
  logic                   row_odd;
  logic [PAIR_ADDR_W-1:0] pair_count;
  logic                   first_odd;
  tag_t                   in_tag;

  always_comb begin
    in_tag.sof    = skid_sof;
    in_tag.eol    = skid_eol;
    in_tag.odd    = skid_sof ? 1'b0 : row_odd;
    in_tag.pair   = skid_sof ? '0 : pair_count;
    in_tag.uv_sof = in_tag.odd && first_odd && (in_tag.pair == '0);
  end

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      row_odd    <= 1'b0;
      pair_count <= '0;
      first_odd  <= 1'b0;
    end else if (take) begin
      if (skid_eol) begin
        row_odd    <= !in_tag.odd;
        pair_count <= '0;
      end else begin
        row_odd    <= in_tag.odd;
        pair_count <= in_tag.pair + 1'b1;
      end
      if (skid_sof) begin
        first_odd <= 1'b1;
      end else if (in_tag.odd) begin
        first_odd <= 1'b0;
      end
    end
  end

  // Advance valid bits and tags
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      valid <= '0;
    end else if (step) begin
      valid <= {valid[LAST_STAGE-2:1], take};
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      tag[1] <= in_tag;
      for (int stage = 2; stage < LAST_STAGE; stage++) begin
        tag[stage] <= tag[stage-1];
      end
    end
  end

  // Matrix partial products
  logic [LANES-1:0][CHANNELS-1:0][CHANNELS-1:0][PARTIAL_W-1:0] low_low2;
  logic [LANES-1:0][CHANNELS-1:0][CHANNELS-1:0][PARTIAL_W-1:0] low_high2;
  logic signed [LANES-1:0][CHANNELS-1:0][CHANNELS-1:0][PARTIAL_W-1:0] high_low2;
  logic signed [LANES-1:0][CHANNELS-1:0][CHANNELS-1:0][PARTIAL_W-1:0] high_high2;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          for (int column = 0; column < CHANNELS; column++) begin
            logic [COEF_SPLIT-1:0] coefficient_low;
            logic signed [CCM_W-COEF_SPLIT-1:0] coefficient_high;
            logic [SPLIT-1:0] low_part;
            logic [PIX_W-SPLIT-1:0] high_part;
            coefficient_low = cfg.ccm[CHANNELS*row+column][COEF_SPLIT-1:0];
            coefficient_high = cfg.ccm[CHANNELS*row+column][CCM_W-1:COEF_SPLIT];
            low_part = skid_rgb[lane][column][SPLIT-1:0];
            high_part = skid_rgb[lane][column][PIX_W-1:SPLIT];
            low_low2[lane][row][column]   <= PARTIAL_W'(coefficient_low) * PARTIAL_W'(low_part);
            low_high2[lane][row][column]  <= PARTIAL_W'(coefficient_low) * PARTIAL_W'(high_part);
            high_low2[lane][row][column]  <= coefficient_high * $signed({1'b0, low_part});
            high_high2[lane][row][column] <= coefficient_high * $signed({1'b0, high_part});
          end
        end
      end
    end
  end

  // Matrix products
  logic signed [LANES-1:0][CHANNELS-1:0][CHANNELS-1:0][PRODUCT_W-1:0] product3;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          for (int column = 0; column < CHANNELS; column++) begin
            product3[lane][row][column] <=
                (PRODUCT_W'($signed(high_high2[lane][row][column])) <<< (COEF_SPLIT + SPLIT)) +
                (PRODUCT_W'($signed(high_low2[lane][row][column])) <<< COEF_SPLIT) +
                (PRODUCT_W'(low_high2[lane][row][column]) << SPLIT) +
                PRODUCT_W'(low_low2[lane][row][column]);
          end
        end
      end
    end
  end

  // Matrix sums
  logic signed [LANES-1:0][CHANNELS-1:0][ACC_W-1:0] sum4;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          sum4[lane][row] <= ACC_W'($signed(product3[lane][row][0])) +
              ACC_W'($signed(product3[lane][row][1])) + ACC_W'($signed(product3[lane][row][2]));
        end
      end
    end
  end

  // Round, offset and saturate
  logic [GAMMA_COPIES-1:0][PIX_W-1:0] linear5;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          logic signed [ACC_W-1:0] value;
          value = (($signed(sum4[lane][row]) + ACC_W'(1 << (CCM_FRAC - 1))) >>> CCM_FRAC) +
              ACC_W'($signed(cfg.offset[row]));
          if (value < 0) begin
            linear5[CHANNELS*lane+row] <= '0;
          end else if (value > ACC_W'(PIX_MAX)) begin
            linear5[CHANNELS*lane+row] <= PIX_MAX;
          end else begin
            linear5[CHANNELS*lane+row] <= PIX_W'(value);
          end
        end
      end
    end
  end

  // Gamma, stages 5 to 8
  logic [GAMMA_COPIES-1:0][GAMMA_W-1:0] gamma9;
  logic [      CORR_W-1:0]              gamma_corrected;
  logic                                 gamma_broken;
  logic                                 gamma_inj_done;

  klt_color_gamma u_gamma (
      .clk          (clk),
      .rst          (rst),
      .flush        (frame.flush),
      .enable       (cfg.gamma_enable),
      .step         (step),
      .in_valid     (valid[4]),
      .in_value     (linear5),
      .out_value    (gamma9),
      .corrected    (gamma_corrected),
      .uncorrectable(gamma_broken),
      .tbl          (tbl),
      .inj          (inj),
      .inj_done     (gamma_inj_done)
  );

  // YCbCr products
  ycc_matrix_t ycc;
  logic signed [LANES-1:0][CHANNELS-1:0][CHANNELS-1:0][YCC_PRODUCT_W-1:0] ycc_product10;

  assign ycc = cfg.full_range ? YCC_FULL : YCC_LIMITED;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          for (int column = 0; column < CHANNELS; column++) begin
            ycc_product10[lane][row][column] <= ycc[row][column] *
                $signed({1'b0, gamma9[CHANNELS*lane+column]});
          end
        end
      end
    end
  end

  // YCbCr sums
  logic signed [LANES-1:0][CHANNELS-1:0][ACC_W-1:0] ycc_sum11;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          ycc_sum11[lane][row] <= ACC_W'($signed(ycc_product10[lane][row][0])) + ACC_W'(
              $signed(ycc_product10[lane][row][1])) + ACC_W'($signed(ycc_product10[lane][row][2]));
        end
      end
    end
  end

  // Round, offset and clamp to 10 bits
  logic [LANES-1:0][CHANNELS-1:0][YUV_W-1:0] ycc12;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int row = 0; row < CHANNELS; row++) begin
          logic signed [ACC_W-1:0] value;
          logic signed [ACC_W-1:0] zero;
          if (row == 0) begin
            zero = cfg.full_range ? 0 : 64;
          end else begin
            zero = CHROMA_ZERO;
          end
          value = (($signed(ycc_sum11[lane][row]) + ACC_W'(1 << 15)) >>> 16) + zero;
          if (value < 0) begin
            ycc12[lane][row] <= '0;
          end else if (value > ACC_W'(YUV_MAX)) begin
            ycc12[lane][row] <= YUV_MAX;
          end else begin
            ycc12[lane][row] <= YUV_W'(value);
          end
        end
      end
    end
  end

  // Chroma row buffer
  logic [CHROMA_SUM_W-1:0] cb_pair;
  logic [CHROMA_SUM_W-1:0] cr_pair;
  logic [  ROW_CODE_W-1:0] row_code;
  logic [  ROW_CODE_W-1:0] row_rdata;
  logic                    row_access;
  logic                    row_write;
  logic [  ROW_CODE_W-1:0] row_inject;
  logic                    row_inj_done;

  assign cb_pair = CHROMA_SUM_W'(ycc12[0][1]) + CHROMA_SUM_W'(ycc12[1][1]);
  assign cr_pair = CHROMA_SUM_W'(ycc12[0][2]) + CHROMA_SUM_W'(ycc12[1][2]);
  assign row_access = step && valid[11];
  assign row_write = row_access && !tag[11].odd;

  klt_secded_enc #(
      .DATA_W (ROW_WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_row_enc (
      .data({cr_pair, cb_pair}),
      .code(row_code)
  );

  // Flip an armed fault into the next even-row word
  klt_inj_mask #(
      .CODE_W(ROW_CODE_W),
      .TARGET(INJ_CHROMA_ROW)
  ) u_row_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(row_write),
      .mask (row_inject),
      .done (row_inj_done)
  );

  klt_ram_sp #(
      .DEPTH(MAX_PAIRS),
      .WIDTH(ROW_CODE_W)
  ) u_row (
      .clk  (clk),
      .en   (row_access),
      .we   (!tag[11].odd),
      .addr (tag[11].pair),
      .wdata(row_code ^ row_inject),
      .rdata(row_rdata)
  );

  // Hold luma and horizontal sums beside the read
  logic [     LANES-1:0][YUV_W-1:0] luma13;
  logic [     LANES-1:0][YUV_W-1:0] luma14;
  logic [ROW_WORD_W-1:0]            pair13;
  logic [ROW_WORD_W-1:0]            pair14;
  logic [ROW_CODE_W-1:0]            raw14;

  always_ff @(posedge clk) begin
    if (step) begin
      luma13 <= {ycc12[1][0], ycc12[0][0]};
      pair13 <= {cr_pair, cb_pair};
      luma14 <= luma13;
      pair14 <= pair13;
      raw14  <= row_rdata;
    end
  end

  // Decode the even-row sums
  logic [ROW_WORD_W-1:0] above14;
  logic                  row_fixed;
  logic                  row_broken;

  klt_secded_dec #(
      .DATA_W (ROW_WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_row_dec (
      .code         (raw14),
      .data         (above14),
      .corrected    (row_fixed),
      .uncorrectable(row_broken)
  );

  // Output stage
  logic                        y_valid;
  logic                        uv_valid;
  logic                        out_sof;
  logic                        out_eol;
  logic                        out_uv_sof;
  logic [LANES-1:0][YUV_W-1:0] out_luma;
  logic [      1:0][YUV_W-1:0] out_chroma;
  logic                        row_check;

  assign step = (!y_valid || y_out.ready) && (!uv_valid || uv_out.ready);
  assign row_check = step && valid[LAST_STAGE-1] && tag[LAST_STAGE-1].odd;

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      y_valid  <= 1'b0;
      uv_valid <= 1'b0;
    end else if (step) begin
      y_valid  <= valid[LAST_STAGE-1];
      uv_valid <= valid[LAST_STAGE-1] && tag[LAST_STAGE-1].odd;
    end else begin
      y_valid  <= y_valid && !y_out.ready;
      uv_valid <= uv_valid && !uv_out.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      logic [CHROMA_SUM_W+1:0] cb_total;
      logic [CHROMA_SUM_W+1:0] cr_total;
      cb_total = (CHROMA_SUM_W + 2)'(above14[CHROMA_SUM_W-1:0])
          + (CHROMA_SUM_W + 2)'(pair14[CHROMA_SUM_W-1:0]) + (CHROMA_SUM_W + 2)'(2);
      cr_total = (CHROMA_SUM_W + 2)'(above14[ROW_WORD_W-1:CHROMA_SUM_W])
          + (CHROMA_SUM_W + 2)'(pair14[ROW_WORD_W-1:CHROMA_SUM_W]) + (CHROMA_SUM_W + 2)'(2);
      out_sof       <= tag[LAST_STAGE-1].sof;
      out_eol       <= tag[LAST_STAGE-1].eol;
      out_uv_sof    <= tag[LAST_STAGE-1].uv_sof;
      out_luma      <= luma14;
      out_chroma[0] <= YUV_W'(cb_total >> 2);
      out_chroma[1] <= YUV_W'(cr_total >> 2);
    end
  end

  assign y_out.valid  = y_valid;
  assign y_out.sof    = out_sof;
  assign y_out.eol    = out_eol;
  assign y_out.data   = out_luma;
  assign uv_out.valid = uv_valid;
  assign uv_out.sof   = out_uv_sof;
  assign uv_out.eol   = out_eol;
  assign uv_out.data  = out_chroma;

  // Report errors
  logic [CORR_W:0] corrected_total;
  logic [FAULT_W-1:0] fault_now;

  always_comb begin
    corrected_total = (CORR_W + 1)'(gamma_corrected) + (CORR_W + 1)'(row_check && row_fixed);
    fault_now = '0;
    fault_now[FLT_ECC_CONFIG] = gamma_broken;
    fault_now[FLT_ECC_DATA] = row_check && row_broken;
  end

  // Register the reports to keep the decoders out of the fault collector paths
  always_ff @(posedge clk) begin
    if (rst) begin
      fault.corrected <= '0;
      fault.fault     <= '0;
    end else begin
      fault.corrected <= corrected_total[CORR_W] ? '1 : corrected_total[CORR_W-1:0];
      fault.fault     <= fault_now;
    end
  end

  assign frame.idle = !skid_valid && (valid == '0) && !y_valid && !uv_valid;

  logic unused_geom;
  assign unused_geom = ^geom;

  // Report injections
  assign inj_done = row_inj_done || gamma_inj_done;

endmodule
