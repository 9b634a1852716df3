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
  localparam int unsigned FRAC_W = PIX_W - $clog2(GAMMA_ENTRIES);
  localparam logic [ADDR_W-1:0] LAST_WORD = ADDR_W'(GAMMA_WORDS - 1);

  // Stage valid bits (4 RAM output, 5 raw word)
  logic               valid4;
  logic               valid5;

  // Table port state
  logic               tail_pending;
  logic [GAMMA_W-1:0] previous_high;
  logic               read_pending;
  logic               read_captured;
  logic [ CODE_W-1:0] read_raw;

  logic               table_write;
  logic               table_read;
  logic [ CODE_W-1:0] even_code;
  logic [ CODE_W-1:0] even_inject;
  logic [ CODE_W-1:0] odd_code;
  logic [ ADDR_W-1:0] odd_addr;
  logic               odd_write;

  assign tbl.ready   = !tail_pending;
  assign table_write = tbl.valid && tbl.ready && tbl.we;
  assign table_read  = tbl.valid && tbl.ready && !tbl.we;

  // Flip an armed fault into the even word of the first copy only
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

  // Encode the even word and the odd word built from its neighbour
  klt_secded_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_even_enc (
      .data(tbl.wdata[0]),
      .code(even_code)
  );

  logic [WORD_W-1:0] odd_word;

  always_comb begin
    if (tail_pending) begin
      odd_word = {previous_high, previous_high};
      odd_addr = LAST_WORD;
    end else begin
      odd_word = {tbl.wdata[0][GAMMA_W-1:0], previous_high};
      odd_addr = tbl.addr - 1'b1;
    end
  end

  assign odd_write = tail_pending || (table_write && (tbl.addr != '0));

  klt_secded_enc #(
      .DATA_W (WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_odd_enc (
      .data(odd_word),
      .code(odd_code)
  );

  // Track the copy sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      tail_pending  <= 1'b0;
      previous_high <= '0;
      read_pending  <= 1'b0;
      read_captured <= 1'b0;
    end else begin
      tail_pending  <= table_write && (tbl.addr == LAST_WORD);
      read_pending  <= table_read;
      read_captured <= read_pending;
      if (table_write) begin
        previous_high <= tbl.wdata[0][WORD_W-1:GAMMA_W];
      end
    end
  end

  // Pipeline read requests
  logic                                read_step;
  logic [GAMMA_COPIES-1:0][ADDR_W-1:0] read_addr;
  logic [GAMMA_COPIES-1:0]             read_odd;
  logic [GAMMA_COPIES-1:0][CODE_W-1:0] even_rdata;
  logic [GAMMA_COPIES-1:0][CODE_W-1:0] odd_rdata;

  assign read_step = step && in_valid && enable;

  always_comb begin
    for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
      read_addr[copy] = in_value[copy][PIX_W-1:FRAC_W+1];
      read_odd[copy]  = in_value[copy][FRAC_W];
    end
  end

  // Six copies of even and odd banks
  for (genvar copy = 0; copy < GAMMA_COPIES; copy++) begin : g_copy
    logic              even_en;
    logic              even_we;
    logic [ADDR_W-1:0] even_addr;
    logic              odd_en;
    logic              odd_we;
    logic [ADDR_W-1:0] odd_bank_addr;
    logic [CODE_W-1:0] even_wdata;

    assign even_wdata = (copy == 0) ? even_code ^ even_inject : even_code;

    always_comb begin
      even_we = table_write;
      odd_we  = odd_write;
      if (table_write || table_read) begin
        even_en   = 1'b1;
        even_addr = tbl.addr;
      end else begin
        even_en   = read_step && !read_odd[copy];
        even_addr = read_addr[copy];
      end
      if (odd_write) begin
        odd_en        = 1'b1;
        odd_bank_addr = odd_addr;
      end else begin
        odd_en        = read_step && read_odd[copy] && !table_write && !table_read;
        odd_bank_addr = read_addr[copy];
      end
    end

    klt_ram_sp #(
        .DEPTH(GAMMA_WORDS),
        .WIDTH(CODE_W)
    ) u_even (
        .clk  (clk),
        .en   (even_en),
        .we   (even_we),
        .addr (even_addr),
        .wdata(even_wdata),
        .rdata(even_rdata[copy])
    );

    klt_ram_sp #(
        .DEPTH(GAMMA_WORDS),
        .WIDTH(CODE_W)
    ) u_odd (
        .clk  (clk),
        .en   (odd_en),
        .we   (odd_we),
        .addr (odd_bank_addr),
        .wdata(odd_code),
        .rdata(odd_rdata[copy])
    );
  end

  // Carry value, fraction and bank select
  logic [GAMMA_COPIES-1:0][ PIX_W-1:0] value4;
  logic [GAMMA_COPIES-1:0][ PIX_W-1:0] value5;
  logic [GAMMA_COPIES-1:0][ PIX_W-1:0] value6;
  logic [GAMMA_COPIES-1:0]             odd4;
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
      value5 <= value4;
      value6 <= value5;
      for (int copy = 0; copy < GAMMA_COPIES; copy++) begin
        raw5[copy] <= odd4[copy] ? odd_rdata[copy] : even_rdata[copy];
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

  // Read back the first copy for the table port
  always_ff @(posedge clk) begin
    if (read_pending) begin
      read_raw <= even_rdata[0];
    end
  end

  logic [WORD_W-1:0] read_word;
  logic              read_fixed;
  logic              read_broken;

  klt_secded_dec #(
      .DATA_W (WORD_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_read_dec (
      .code         (read_raw),
      .data         (read_word),
      .corrected    (read_fixed),
      .uncorrectable(read_broken)
  );

  assign tbl.rvalid   = read_captured;
  assign tbl.rdata[0] = read_word;
  assign tbl.rerror   = read_captured && read_broken;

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
      fixed_count += CORR_W'(read_fixed);
    end
  end

  assign corrected = fixed_count;
  assign uncorrectable = (step && valid5 && enable && (|broken5)) || (read_captured && read_broken);

endmodule
