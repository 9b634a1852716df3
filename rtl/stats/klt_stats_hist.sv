// Statistics luma histogram

module klt_stats_hist
  import klt_pkg::*;
#(
    parameter int unsigned LANES    = 2,
    parameter int unsigned CHANNELS = 3
) (
    input  logic                                                              clk,
    input  logic                                                              rst,
    input  logic                                                              flush,
    input  logic                                                              in_valid,
    input  logic     [                 LANES-1:0][   CHANNELS-1:0][PIX_W-1:0] in_rgb,
    input  logic                                                              move,
    input  logic                                                              read_en,
    input  logic     [$clog2(STATS_BINS / 4)-1:0]                             read_word,
    output logic     [                       3:0][STATS_SUM_W-1:0]            read_data,
    output logic     [                       1:0]                             read_corrected,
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
  localparam int unsigned WORD_BINS = 4;
  localparam int unsigned WORDS = STATS_BINS / WORD_BINS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned PART_W = 2 * STATS_SUM_W;
  localparam int unsigned PART_CODE_W = PART_W + RAM_CHECK_W;
  localparam int unsigned WORD_CODE_W = 2 * PART_CODE_W;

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

  // Give each distinct bin of the pair one port
  // The first lane of a bin owns its port and adds every lane in that bin,
  // so two ports never write one bin.
  logic [LANES-1:0]            port_on;
  logic [LANES-1:0][INC_W-1:0] increment;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      port_on[lane]   = valid3;
      increment[lane] = '0;
      for (int other = 0; other < LANES; other++) begin
        if (bin3[other] == bin3[lane]) begin
          increment[lane] += INC_W'(1);
          if (other < lane) begin
            port_on[lane] = 1'b0;
          end
        end
      end
    end
  end

  // Read the bins, forwarding the words written in this cycle
  // A bin written by the pair ahead lands in the flops only at the end of this
  // cycle, so its new word is taken from the write port instead.
  code_t                        code       [STATS_BINS];
  logic                         valid4;
  logic  [LANES-1:0]            port_on4;
  logic  [LANES-1:0][BIN_W-1:0] bin4;
  logic  [LANES-1:0][INC_W-1:0] increment4;
  code_t [LANES-1:0]            old4;
  code_t [LANES-1:0]            new4;
  logic  [LANES-1:0]            write4;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      valid4   <= 1'b0;
      port_on4 <= '0;
    end else begin
      valid4   <= valid3;
      port_on4 <= port_on;
    end
  end

  always_ff @(posedge clk) begin
    bin4       <= bin3;
    increment4 <= increment;
    for (int lane = 0; lane < LANES; lane++) begin
      old4[lane] <= code[bin3[lane]];
      for (int other = 0; other < LANES; other++) begin
        if (write4[other] && bin4[other] == bin3[lane]) begin
          old4[lane] <= new4[other];
        end
      end
    end
  end

  // Flip the bin of the first pixel counted after arming
  logic  inj_write;
  code_t flip;
  logic  count_inj_done;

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
      .done (count_inj_done)
  );

  // Add and write back with fresh parity
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write4[lane] = valid4 && port_on4[lane];
      new4[lane]   = encode(old4[lane][STATS_SUM_W-1:0] + STATS_SUM_W'(increment4[lane]));
      if (lane == 0) begin
        new4[lane] ^= flip;
      end
    end
  end

  // Step the move through the RAM words
  logic                   move_active;
  logic [WORD_ADDR_W-1:0] move_addr;
  logic                   move_last;

  assign move_last = move_active && move_addr == WORD_ADDR_W'(WORDS - 1);

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      move_active <= 1'b0;
      move_addr   <= '0;
    end else if (move) begin
      move_active <= 1'b1;
      move_addr   <= '0;
    end else if (move_active) begin
      move_active <= !move_last;
      move_addr   <= move_addr + 1'b1;
    end
  end

  // Clear the bank with the last read of a move, and on a flush
  always_ff @(posedge clk) begin
    for (int bin = 0; bin < STATS_BINS; bin++) begin
      if (rst || flush || move_last) begin
        code[bin] <= '0;
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (write4[lane] && bin4[lane] == BIN_W'(bin)) begin
            code[bin] <= new4[lane];
          end
        end
      end
    end
  end

  // Read the four bins of a RAM word for the move
  // Nothing is counted during a move, so these reads need no forwarding.
  logic                    move4;
  logic  [WORD_ADDR_W-1:0] move_addr4;
  code_t [  WORD_BINS-1:0] moved4;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      move4 <= 1'b0;
    end else begin
      move4 <= move_active;
    end
  end

  always_ff @(posedge clk) begin
    move_addr4 <= move_addr;
    for (int part = 0; part < WORD_BINS; part++) begin
      moved4[part] <= code[{move_addr, 2'(part)}];
    end
  end

  // Check every word read for an update or for the move
  // The check reads the old word beside the adder, not its sum, which keeps
  // the parity tree off the carry chain.
  logic [    LANES-1:0] port_failed;
  logic [WORD_BINS-1:0] move_failed;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      port_failed[lane] = write4[lane] && failed(old4[lane]);
    end
    for (int part = 0; part < WORD_BINS; part++) begin
      move_failed[part] = move4 && failed(moved4[part]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      update_broken <= 1'b0;
    end else begin
      update_broken <= |{port_failed, move_failed};
    end
  end

  // Encode the moved bins, two to a codeword
  logic [  WORD_BINS-1:0][STATS_SUM_W-1:0] move_bins;
  logic [PART_CODE_W-1:0]                  low_code;
  logic [PART_CODE_W-1:0]                  high_code;

  always_comb begin
    for (int part = 0; part < WORD_BINS; part++) begin
      move_bins[part] = moved4[part][STATS_SUM_W-1:0];
    end
  end

  klt_secded_enc #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_low_enc (
      .data(move_bins[1:0]),
      .code(low_code)
  );

  klt_secded_enc #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_high_enc (
      .data(move_bins[3:2]),
      .code(high_code)
  );

  // Register the RAM write
  logic                   write5;
  logic [WORD_ADDR_W-1:0] write_addr5;
  logic [PART_CODE_W-1:0] low_code5;
  logic [PART_CODE_W-1:0] high_code5;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      write5 <= 1'b0;
    end else begin
      write5 <= move4;
    end
  end

  always_ff @(posedge clk) begin
    write_addr5 <= move_addr4;
    low_code5   <= low_code;
    high_code5  <= high_code;
  end

  // Flip the first codeword of the next word moved after arming
  logic [PART_CODE_W-1:0] ram_flip;
  logic                   ram_inj_done;

  klt_inj_mask #(
      .CODE_W(PART_CODE_W),
      .TARGET(INJ_HIST_RAM)
  ) u_ram_inj_mask (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(write5),
      .mask (ram_flip),
      .done (ram_inj_done)
  );

  assign inj_done = count_inj_done || ram_inj_done;

  // Keep the moved histogram in one RAM bank
  // A move runs only while no bank holds a histogram in the RAM, so it never
  // meets a readout on the port.
  logic [WORD_CODE_W-1:0] read_code;

  klt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (write5 || read_en),
      .we   (write5),
      .addr (write5 ? write_addr5 : read_word),
      .wdata({high_code5, low_code5 ^ ram_flip}),
      .rdata(read_code)
  );

  // Decode the read word
  logic [1:0] part_fixed;
  logic [1:0] part_broken;

  klt_secded_dec #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_low_dec (
      .code         (read_code[PART_CODE_W-1:0]),
      .data         (read_data[1:0]),
      .corrected    (part_fixed[0]),
      .uncorrectable(part_broken[0])
  );

  klt_secded_dec #(
      .DATA_W (PART_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_high_dec (
      .code         (read_code[WORD_CODE_W-1:PART_CODE_W]),
      .data         (read_data[3:2]),
      .corrected    (part_fixed[1]),
      .uncorrectable(part_broken[1])
  );

  assign read_corrected = 2'(part_fixed[0]) + 2'(part_fixed[1]);
  assign read_broken = |part_broken;

  // Hold the unit busy until a failed check has been reported
  assign busy = valid2 || valid3 || valid4 || move_active || move4 || write5 || update_broken;

endmodule
