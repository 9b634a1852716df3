// HDR stagger store

module klt_hdr_store
  import klt_pkg::*;
#(
    parameter int unsigned INDEX_W = 21
) (
    input  logic                                               clk,
    input  logic                                               rst,
    input  logic                                               flush,
    input  logic                                               start,
    input  logic                                               en,
    input  logic     [             1:0]                        exposures,
    input  logic                                               write,
    input  logic                                               read,
    input  logic                                               exposure,
    input  logic                                               row_odd,
    input  logic     [     INDEX_W-1:0]                        index,
    input  logic     [STORE_DATA_W-1:0]                        wdata,
    input  inj_req_t                                           inj,
    output logic                                               inj_done,
    output logic     [             1:0][1:0][STORE_DATA_W-1:0] words,
    output logic     [      CORR_W-1:0]                        corrected,
    output logic                                               uncorrectable
);

  localparam int unsigned CODE_W = STORE_DATA_W + RAM_CHECK_W;
  localparam int unsigned POOLS = 2 * (MAX_EXPOSURES - 1);

  logic three;
  logic clear;
  logic [STORE_ADDR_W-1:0] addr;

  // Marks: words written this frame, per pool {exposure, row parity}
  logic [POOLS-1:0][INDEX_W-1:0] marks;
  logic [POOLS-1:0][INDEX_W-1:0] mark_base;
  logic [POOLS-1:0] marked;
  logic [1:0] write_pool;

  // Bank access
  logic [1:0] write_bank;
  logic [STORE_BANKS-1:0] bank_write;
  logic [STORE_BANKS-1:0] bank_read;
  logic [CODE_W-1:0] write_code;
  logic [STORE_BANKS-1:0][CODE_W-1:0] inject;
  logic [STORE_BANKS-1:0] bank_done;

  // Read stage
  logic [STORE_BANKS-1:0] s1_read;
  logic s1_high;
  logic [STORE_BANKS-1:0][CODE_W-1:0] ram_rdata;
  logic [STORE_BANKS-1:0][STORE_DATA_W-1:0] ram_data;
  logic [STORE_BANKS-1:0][STORE_DATA_W-1:0] read_data;
  logic [STORE_BANKS-1:0] ram_corrected;
  logic [STORE_BANKS-1:0] ram_uncorrectable;
  logic [CORR_W-1:0] correct_count;

  assign three = (exposures == 2'd3);
  assign addr = index[STORE_ADDR_W-1:0];

  // Check reads against the marks
  assign clear = flush || start;
  assign mark_base = clear ? '0 : marks;
  assign write_pool = {exposure, row_odd};

  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      marked[pool] = index < mark_base[pool];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      marks <= '0;
    end
    if (!rst && write) begin
      marks[write_pool] <= mark_base[write_pool] + 1'b1;
    end
  end

  // Steer the access. With two exposures bit 14 of the pool index picks the
  // upper bank pair, with three the exposure does.
  assign write_bank = {three ? exposure : index[STORE_ADDR_W], row_odd};

  always_comb begin
    bank_write = '0;
    bank_read  = '0;
    if (write) begin
      bank_write[write_bank] = 1'b1;
    end
    if (read) begin
      if (three) begin
        bank_read = marked;
      end else begin
        bank_read[{index[STORE_ADDR_W], 1'b0}] = marked[0];
        bank_read[{index[STORE_ADDR_W], 1'b1}] = marked[1];
      end
    end
  end

  klt_secded_enc #(
      .DATA_W (STORE_DATA_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_enc (
      .data(wdata),
      .code(write_code)
  );

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
    klt_inj_mask #(
        .CODE_W(CODE_W),
        .TARGET(inj_target_e'(INJ_TARGET_W'(INJ_STORE_BANK0) + INJ_TARGET_W'(bank)))
    ) u_inj (
        .clk  (clk),
        .rst  (rst),
        .inj  (inj),
        .write(bank_write[bank]),
        .mask (inject[bank]),
        .done (bank_done[bank])
    );

    klt_ram_sp #(
        .DEPTH(STORE_WORDS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write[bank] || bank_read[bank]),
        .we   (bank_write[bank]),
        .addr (addr),
        .wdata(write_code ^ inject[bank]),
        .rdata(ram_rdata[bank])
    );

    klt_secded_dec #(
        .DATA_W (STORE_DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_dec (
        .code         (ram_rdata[bank]),
        .data         (ram_data[bank]),
        .corrected    (ram_corrected[bank]),
        .uncorrectable(ram_uncorrectable[bank])
    );

    assign read_data[bank] = s1_read[bank] ? ram_data[bank] : '0;
  end

  assign inj_done = |bank_done;

  // Register the read stage
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      s1_read <= '0;
      s1_high <= 1'b0;
    end else if (en) begin
      s1_read <= bank_read;
      s1_high <= index[STORE_ADDR_W];
    end
  end

  // Sort words by exposure and row parity
  always_ff @(posedge clk) begin
    if (en) begin
      for (int parity = 0; parity < 2; parity++) begin
        words[0][parity] <= read_data[{three?1'b0 : s1_high, parity[0]}];
        words[1][parity] <= three ? read_data[{1'b1, parity[0]}] : '0;
      end
    end
  end

  // Report errors once per read
  always_comb begin
    correct_count = '0;
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      correct_count += CORR_W'(s1_read[bank] && ram_corrected[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      corrected     <= '0;
      uncorrectable <= 1'b0;
    end else begin
      corrected     <= en ? correct_count : '0;
      uncorrectable <= en && (s1_read & ram_uncorrectable) != '0;
    end
  end

endmodule
