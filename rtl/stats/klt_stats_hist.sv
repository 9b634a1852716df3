// Statistics luma histogram

module klt_stats_hist
  import klt_pkg::*;
#(
    parameter int unsigned LANES    = 2,
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned BANKS    = 2
) (
    input  logic                                                              clk,
    input  logic                                                              rst,
    input  logic                                                              flush,
    input  logic                                                              in_valid,
    input  logic     [                 LANES-1:0][   CHANNELS-1:0][PIX_W-1:0] in_rgb,
    input  logic     [         $clog2(BANKS)-1:0]                             fill_bank,
    input  logic     [                 BANKS-1:0]                             clear_bank,
    input  logic     [         $clog2(BANKS)-1:0]                             read_bank,
    input  logic     [$clog2(STATS_BINS / 4)-1:0]                             read_word,
    output logic     [                       3:0][STATS_SUM_W-1:0]            read_data,
    output logic                                                              read_broken,
    output logic                                                              update_broken,
    input  inj_req_t                                                          inj,
    output logic                                                              inj_done,
    output logic                                                              busy
);

  localparam int unsigned BIN_W = $clog2(STATS_BINS);
  localparam int unsigned LUMA_FRAC = 8;
  localparam int unsigned LUMA_W = PIX_W + LUMA_FRAC;
  localparam int unsigned INC_W = $clog2(LANES + 1);
  localparam int unsigned PARITY_W = 2;
  localparam int unsigned CODE_W = STATS_SUM_W + PARITY_W;

  // Keep the parity of the even count bits in bit 32 and of the odd ones in
  // bit 33. Each codeword bit then checks in the group of its own index, so two
  // adjacent flips always fail a check.
  typedef logic [CODE_W-1:0] code_t;

  function automatic code_t encode(logic [STATS_SUM_W-1:0] value);
    logic [PARITY_W-1:0] parity;
    parity = '0;
    for (int unsigned position = 0; position < STATS_SUM_W; position++) begin
      parity[position%PARITY_W] ^= value[position];
    end
    return {parity, value};
  endfunction

  function automatic logic failed(code_t code);
    logic [PARITY_W-1:0] syndrome;
    syndrome = '0;
    for (int unsigned position = 0; position < CODE_W; position++) begin
      syndrome[position%PARITY_W] ^= code[position];
    end
    return |syndrome;
  endfunction

  // Weight the channels
  logic                                       valid2;
  logic [LANES-1:0][CHANNELS-1:0][LUMA_W-1:0] weighted2;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      weighted2[lane][0] <= LUMA_W'(in_rgb[lane][0]) * LUMA_W'(LUMA_WEIGHT_R);
      weighted2[lane][1] <= LUMA_W'(in_rgb[lane][1]) * LUMA_W'(LUMA_WEIGHT_G);
      weighted2[lane][2] <= LUMA_W'(in_rgb[lane][2]) * LUMA_W'(LUMA_WEIGHT_B);
    end
  end

  // Sum the luma bin
  logic                        valid3;
  logic [LANES-1:0][BIN_W-1:0] bin3;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      bin3[lane] <= BIN_W'((weighted2[lane][0] + weighted2[lane][1] + weighted2[lane][2]) >>
                           (LUMA_W - BIN_W));
    end
  end

  // Decode the bins into increments
  // Both pixels of a pair may land in one bin, so every counter adds 0, 1 or 2
  // in each cycle with its own incrementer. No selected bin is read and written
  // back, which leaves no hazard to forward.
  logic             valid4;
  logic [BIN_W-1:0] first_bin4;
  logic [INC_W-1:0] increment4 [STATS_BINS];

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid4 <= 1'b0;
      for (int bin = 0; bin < STATS_BINS; bin++) begin
        increment4[bin] <= '0;
      end
    end else begin
      valid4 <= valid3;
      for (int bin = 0; bin < STATS_BINS; bin++) begin
        logic [INC_W-1:0] hits;
        hits = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          hits += INC_W'(valid3 && bin3[lane] == BIN_W'(bin));
        end
        increment4[bin] <= hits;
      end
    end
  end

  always_ff @(posedge clk) begin
    first_bin4 <= bin3[0];
  end

  // Flip the bin of the first pixel counted after arming
  logic  inj_write;
  code_t flip;

  assign inj_write = valid4 && !flush;

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_STATS_HIST)
  ) u_inj_mask (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(inj_write),
      .mask (flip),
      .done (inj_done)
  );

  // Count into the fill bank with fresh parity
  code_t code[BANKS][STATS_BINS];
  code_t total[STATS_BINS];

  always_comb begin
    for (int bin = 0; bin < STATS_BINS; bin++) begin
      total[bin] = encode(code[fill_bank][bin][STATS_SUM_W-1:0] + STATS_SUM_W'(increment4[bin]));
      if (first_bin4 == BIN_W'(bin)) begin
        total[bin] ^= flip;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int bin = 0; bin < STATS_BINS; bin++) begin
        if (rst || clear_bank[bank]) begin
          code[bank][bin] <= '0;
        end else if (fill_bank == $clog2(BANKS)'(bank) && increment4[bin] != '0) begin
          code[bank][bin] <= total[bin];
        end
      end
    end
  end

  // Check every stored word being updated
  // The check reads the stored word beside the incrementer, not its sum, which
  // keeps the parity tree off the carry chain.
  logic [STATS_BINS-1:0] update_failed;

  always_comb begin
    for (int bin = 0; bin < STATS_BINS; bin++) begin
      update_failed[bin] = increment4[bin] != '0 && failed(code[fill_bank][bin]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      update_broken <= 1'b0;
    end else begin
      update_broken <= |update_failed;
    end
  end

  // Select and check four bins for a readout word
  code_t [3:0] read_code;

  always_comb begin
    read_broken = 1'b0;
    for (int part = 0; part < 4; part++) begin
      read_code[part] = code[read_bank][{read_word, 2'(part)}];
      read_data[part] = read_code[part][STATS_SUM_W-1:0];
      read_broken |= failed(read_code[part]);
    end
  end

  // Hold the bank incomplete until a failed check has been reported
  assign busy = valid2 || valid3 || valid4 || update_broken;

endmodule
