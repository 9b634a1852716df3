// Interpolated gamma tables

module klt_color_gamma
  import klt_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst,
    input  logic                                            flush,
    input  logic                                            enable,
    input  logic                                            step,
    input  logic                                            in_valid,
    input  logic            [GAMMA_COPIES-1:0][  PIX_W-1:0] in_value,
    output logic            [GAMMA_COPIES-1:0][GAMMA_W-1:0] out_value,
    output logic            [      CORR_W-1:0]              corrected,
    output logic                                            uncorrectable,
           klt_tbl_if.slave                                 tbl,
    input  inj_req_t                                        inj,
    output logic                                            inj_done
);

  localparam int unsigned WORD_W = 2 * GAMMA_W;
  localparam int unsigned CODE_W = WORD_W + RAM_CHECK_W;
  localparam int unsigned ADDR_W = $clog2(GAMMA_WORDS);
  localparam int unsigned HALF_W = ADDR_W - 1;
  localparam int unsigned LANES = 2;
  localparam int unsigned FRAC_W = PIX_W - $clog2(GAMMA_ENTRIES);
  localparam logic [HALF_W-1:0] LAST_PAIR = HALF_W'(GAMMA_WORDS / 2 - 1);

  // Stage valid bits (4 RAM output, 5 raw word)
  logic                           valid4;
  logic                           valid5;

  // Table port state
  logic                           tail_pending;
  logic [GAMMA_W-1:0]             previous_high;
  logic                           read_pending;
  logic                           read_captured;

  logic                           table_write;
  logic                           table_read;
  logic [ HALF_W-1:0]             pair_addr;
  logic [  LANES-1:0][CODE_W-1:0] even_code;
  logic [ CODE_W-1:0]             even_inject;
  logic [  LANES-1:0][CODE_W-1:0] odd_code;
  logic [  LANES-1:0][WORD_W-1:0] odd_word;
  logic [  LANES-1:0][HALF_W-1:0] odd_addr;
  logic [  LANES-1:0]             odd_write;

  assign tbl.ready   = !tail_pending;
  assign table_write = tbl.valid && tbl.ready && tbl.we;
  assign table_read  = tbl.valid && tbl.ready && !tbl.we;
  assign pair_addr   = tbl.addr[HALF_W-1:0];

  // Flip an armed fault into the lane 0 even word of the first copy only
  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_GAM_ACTIVE)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(table_write),
      .mask (even_inject),
      .done (inj_done)
  );

  // Build the odd words of a transfer. Odd word 2a pairs the two words of
  // transfer a, and odd word 2a - 1 pairs lane 0 with the high entry of the
  // transfer before it, so the odd half of parity 1 trails by one address.
  always_comb begin
    odd_word[0]  = {tbl.wdata[1][GAMMA_W-1:0], tbl.wdata[0][WORD_W-1:GAMMA_W]};
    odd_addr[0]  = pair_addr;
    odd_write[0] = table_write;
    if (tail_pending) begin
      odd_word[1] = {previous_high, previous_high};
      odd_addr[1] = LAST_PAIR;
    end else begin
      odd_word[1] = {tbl.wdata[0][GAMMA_W-1:0], previous_high};
      odd_addr[1] = pair_addr - 1'b1;
    end
    odd_write[1] = tail_pending || (table_write && pair_addr != '0);
  end

  // Encode both lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    klt_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_even_enc (
        .data(tbl.wdata[lane]),
        .code(even_code[lane])
    );

    klt_secded_enc #(
        .DATA_W (WORD_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_odd_enc (
        .data(odd_word[lane]),
        .code(odd_code[lane])
    );
  end

  // Track the copy sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      tail_pending  <= 1'b0;
      previous_high <= '0;
      read_pending  <= 1'b0;
      read_captured <= 1'b0;
    end else begin
      tail_pending  <= table_write && (pair_addr == LAST_PAIR);
      read_pending  <= table_read;
      read_captured <= read_pending;
      if (table_write) begin
        previous_high <= tbl.wdata[1][WORD_W-1:GAMMA_W];
      end
    end
  end

  // Pipeline read requests
  logic                                            read_step;
  logic [GAMMA_COPIES-1:0][HALF_W-1:0]             read_addr;
  logic [GAMMA_COPIES-1:0]                         read_half;
  logic [GAMMA_COPIES-1:0]                         read_odd;
  logic [GAMMA_COPIES-1:0][ LANES-1:0][CODE_W-1:0] even_rdata;
  logic [GAMMA_COPIES-1:0][ LANES-1:0][CODE_W-1:0] odd_rdata;

  assign read_step = step && in_valid && enable;

  always_comb begin
    for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
      read_addr[copy] = in_value[copy][PIX_W-1:FRAC_W+2];
      read_half[copy] = in_value[copy][FRAC_W+1];
      read_odd[copy]  = in_value[copy][FRAC_W];
    end
  end

  // Six copies of even and odd banks, each split by word parity so that a
  // transfer writes two words of each bank in one cycle
  for (genvar copy = 0; copy < GAMMA_COPIES; copy++) begin : g_copy
    for (genvar half = 0; half < LANES; half++) begin : g_half
      logic              even_en;
      logic [HALF_W-1:0] even_addr;
      logic              odd_en;
      logic [HALF_W-1:0] odd_bank_addr;
      logic [CODE_W-1:0] even_wdata;

      assign even_wdata = (copy == 0 && half == 0) ? even_code[half] ^ even_inject
                                                     : even_code[half];

      always_comb begin
        if (table_write || table_read) begin
          even_en   = 1'b1;
          even_addr = pair_addr;
        end else begin
          even_en   = read_step && !read_odd[copy] && read_half[copy] == 1'(half);
          even_addr = read_addr[copy];
        end
        if (odd_write[half]) begin
          odd_en        = 1'b1;
          odd_bank_addr = odd_addr[half];
        end else begin
          odd_en = read_step && read_odd[copy] && read_half[copy] == 1'(half) &&
              !table_write && !table_read;
          odd_bank_addr = read_addr[copy];
        end
      end

      klt_ram_sp #(
          .DEPTH(GAMMA_WORDS / 2),
          .WIDTH(CODE_W)
      ) u_even (
          .clk  (clk),
          .en   (even_en),
          .we   (table_write),
          .addr (even_addr),
          .wdata(even_wdata),
          .rdata(even_rdata[copy][half])
      );

      klt_ram_sp #(
          .DEPTH(GAMMA_WORDS / 2),
          .WIDTH(CODE_W)
      ) u_odd (
          .clk  (clk),
          .en   (odd_en),
          .we   (odd_write[half]),
          .addr (odd_bank_addr),
          .wdata(odd_code[half]),
          .rdata(odd_rdata[copy][half])
      );
    end
  end

  // Carry value, fraction and bank select
  logic [GAMMA_COPIES-1:0][ PIX_W-1:0] value4;
  logic [GAMMA_COPIES-1:0][ PIX_W-1:0] value5;
  logic [GAMMA_COPIES-1:0][ PIX_W-1:0] value6;
  logic [GAMMA_COPIES-1:0]             odd4;
  logic [GAMMA_COPIES-1:0]             half4;
  logic [GAMMA_COPIES-1:0][CODE_W-1:0] raw5;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid4 <= 1'b0;
      valid5 <= 1'b0;
    end else if (step) begin
      valid4 <= in_valid;
      valid5 <= valid4;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      value4 <= in_value;
      odd4   <= read_odd;
      half4  <= read_half;
      value5 <= value4;
      value6 <= value5;
      for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
        raw5[copy] <= odd4[copy] ? odd_rdata[copy][half4[copy]] : even_rdata[copy][half4[copy]];
      end
    end
  end

  // Decode both entries
  logic [GAMMA_COPIES-1:0][WORD_W-1:0] word5;
  logic [GAMMA_COPIES-1:0]             fixed5;
  logic [GAMMA_COPIES-1:0]             broken5;

  for (genvar copy = 0; copy < GAMMA_COPIES; copy++) begin : g_decode
    klt_secded_dec #(
        .DATA_W (WORD_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_dec (
        .code         (raw5[copy]),
        .data         (word5[copy]),
        .corrected    (fixed5[copy]),
        .uncorrectable(broken5[copy])
    );
  end

  logic [GAMMA_COPIES-1:0][GAMMA_W-1:0] low6;
  logic [GAMMA_COPIES-1:0][GAMMA_W-1:0] high6;

  always_ff @(posedge clk) begin
    if (step) begin
      for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
        low6[copy]  <= word5[copy][GAMMA_W-1:0];
        high6[copy] <= word5[copy][WORD_W-1:GAMMA_W];
      end
    end
  end

  // Interpolate between the two entries
  always_ff @(posedge clk) begin
    if (step) begin
      for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
        logic signed [GAMMA_W+1:0] delta;
        logic signed [GAMMA_W+FRAC_W+2:0] blend;
        delta = $signed({2'b00, high6[copy]}) - $signed({2'b00, low6[copy]});
        blend = $signed({3'b000, low6[copy], {FRAC_W{1'b0}}}) + delta * $signed(
            {1'b0, value6[copy][FRAC_W-1:0]}) + $signed((GAMMA_W + FRAC_W + 3)'(1 << (FRAC_W - 1)));
        if (enable) begin
          out_value[copy] <= GAMMA_W'(blend >>> FRAC_W);
        end else begin
          out_value[copy] <= value6[copy][PIX_W-1:PIX_W-GAMMA_W];
        end
      end
    end
  end

  // Read back both even words of the first copy for the table port
  logic [LANES-1:0][CODE_W-1:0] read_raw;
  logic [LANES-1:0][WORD_W-1:0] read_word;
  logic [LANES-1:0]             read_fixed;
  logic [LANES-1:0]             read_broken;

  always_ff @(posedge clk) begin
    if (read_pending) begin
      read_raw <= even_rdata[0];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    klt_secded_dec #(
        .DATA_W (WORD_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_read_dec (
        .code         (read_raw[lane]),
        .data         (read_word[lane]),
        .corrected    (read_fixed[lane]),
        .uncorrectable(read_broken[lane])
    );

    assign tbl.rdata[lane]  = read_word[lane];
    assign tbl.rerror[lane] = read_captured && read_broken[lane];
  end

  assign tbl.rvalid = read_captured;

  // Count errors as words advance
  logic [CORR_W-1:0] fixed_count;

  always_comb begin
    fixed_count = '0;
    if (step && valid5 && enable) begin
      for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
        fixed_count += CORR_W'(fixed5[copy]);
      end
    end
    if (read_captured) begin
      fixed_count += CORR_W'(read_fixed[0]) + CORR_W'(read_fixed[1]);
    end
  end

  assign corrected = fixed_count;
  assign uncorrectable = (step && valid5 && enable && (|broken5)) || (read_captured && (|read_broken));

endmodule
