// Shading grid lanes and table port

module klt_shading_grid
  import klt_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = 10
) (
    input  logic                                                            clk,
    input  logic                                                            rst,
    input  bayer_e                                                          bayer,
    input  logic                                                            engine_busy,
           klt_tbl_if.slave                                                 tbl,
    input  logic            [       1:0]                                    read_en,
    input  logic            [       1:0][WORD_ADDR_W-1:0]                   read_word,
    output logic            [       1:0][            1:0][2*SHD_GAIN_W-1:0] read_data,
    output logic            [CORR_W-1:0]                                    corrected,
    output logic                                                            uncorrectable,
    input  inj_req_t                                                        inj,
    output logic                                                            inj_done
);

  localparam int unsigned DATA_W = 2 * SHD_GAIN_W;
  localparam int unsigned CODE_W = DATA_W + RAM_CHECK_W;
  localparam int unsigned LANE_ADDR_W = 9;
  localparam logic [WORD_ADDR_W-1:0] HALF = WORD_ADDR_W'(SHD_BANK_WORDS);

  logic host;
  logic [1:0] high;
  logic [1:0][LANE_ADDR_W-1:0] lane_addr;
  logic [SHD_BANKS-1:0] engine_read;
  logic [SHD_BANKS-1:0][CODE_W-1:0] write_code;
  logic [CODE_W-1:0] inject;
  logic [SHD_BANKS-1:0][CODE_W-1:0] ram_code;
  logic [SHD_BANKS-1:0][CODE_W-1:0] code;
  logic [SHD_BANKS-1:0][DATA_W-1:0] data;
  logic [SHD_BANKS-1:0] lane_corrected;
  logic [SHD_BANKS-1:0] lane_error;
  logic host_read_1;
  logic host_read_2;
  logic [SHD_BANKS-1:0] engine_read_1;
  logic [SHD_BANKS-1:0] engine_read_2;
  logic [1:0] high_1;
  logic [1:0] high_2;

  assign tbl.ready = !rst && !engine_busy;
  assign host = tbl.valid && tbl.ready;

  // Flip an armed fault into lane 0 of the next table write
  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_SHD_ACTIVE)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(host && tbl.we),
      .mask (inject),
      .done (inj_done)
  );

  // Split each engine word into lane half and address
  always_comb begin
    for (int engine = 0; engine < 2; engine++) begin
      high[engine] = (read_word[engine] >= HALF);
      lane_addr[engine] = high[engine] ? LANE_ADDR_W'(read_word[engine] - HALF)
                                       : LANE_ADDR_W'(read_word[engine]);
    end
  end

  // Give each lane to the engine of its channel's row parity
  for (genvar lane = 0; lane < SHD_BANKS; lane++) begin : g_lane
    localparam int unsigned CHANNEL = lane / 2;
    localparam logic HALF_BIT = 1'(lane % 2);
    logic owner;
    logic engine_access;
    logic [LANE_ADDR_W-1:0] addr;
    logic [CODE_W-1:0] lane_inject;

    assign owner = CHANNEL[1] ^ bayer[1];
    assign engine_access = read_en[owner] && (high[owner] == HALF_BIT);
    assign engine_read[lane] = engine_access && !host;
    assign addr = host ? tbl.addr : lane_addr[owner];
    assign lane_inject = (lane == 0) ? inject : '0;

    klt_secded_enc #(
        .DATA_W (DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_enc (
        .data(tbl.wdata[lane]),
        .code(write_code[lane])
    );

    klt_ram_sp #(
        .DEPTH(SHD_BANK_WORDS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (host || engine_read[lane]),
        .we   (host && tbl.we),
        .addr (addr),
        .wdata(write_code[lane] ^ lane_inject),
        .rdata(ram_code[lane])
    );

    klt_secded_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(RAM_CHECK_W)
    ) u_dec (
        .code         (code[lane]),
        .data         (data[lane]),
        .corrected    (lane_corrected[lane]),
        .uncorrectable(lane_error[lane])
    );
  end

  // Register the RAM output before decoding
  always_ff @(posedge clk) begin
    code <= ram_code;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      host_read_1   <= 1'b0;
      host_read_2   <= 1'b0;
      engine_read_1 <= '0;
      engine_read_2 <= '0;
    end else begin
      host_read_1   <= host && !tbl.we;
      host_read_2   <= host_read_1;
      engine_read_1 <= engine_read;
      engine_read_2 <= engine_read_1;
    end
  end

  always_ff @(posedge clk) begin
    high_1 <= high;
    high_2 <= high_1;
  end

  // Return host reads two cycles after the transfer
  assign tbl.rvalid = host_read_2;
  assign tbl.rdata  = data;
  assign tbl.rerror = lane_error & {SHD_BANKS{host_read_2}};

  // Route decoded words to the engines
  always_comb begin
    for (int engine = 0; engine < 2; engine++) begin
      for (int column = 0; column < 2; column++) begin
        read_data[engine][column] = data[{engine[0]^bayer[1], column[0]^bayer[0], high_2[engine]}];
      end
    end
  end

  // Count errors of engine reads
  always_comb begin
    corrected = '0;
    for (int lane = 0; lane < SHD_BANKS; lane++) begin
      corrected += CORR_W'(engine_read_2[lane] && lane_corrected[lane]);
    end
  end

  assign uncorrectable = |(engine_read_2 & lane_error);

endmodule
