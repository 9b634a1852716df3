// Statistics luma histogram

module klt_stats_hist
  import klt_pkg::*;
#(
    parameter int unsigned LANES    = 2,
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned BANKS    = 2
) (
    input  logic                                                          clk,
    input  logic                                                          rst,
    input  logic                                                          flush,
    input  logic                                                          in_valid,
    input  logic [                 LANES-1:0][   CHANNELS-1:0][PIX_W-1:0] in_rgb,
    input  logic [         $clog2(BANKS)-1:0]                             fill_bank,
    input  logic [                 BANKS-1:0]                             clear_bank,
    input  logic [         $clog2(BANKS)-1:0]                             read_bank,
    input  logic [$clog2(STATS_BINS / 4)-1:0]                             read_word,
    output logic [                       3:0][STATS_SUM_W-1:0]            read_data,
    output logic                                                          busy
);

  localparam int unsigned BIN_W = $clog2(STATS_BINS);
  localparam int unsigned LUMA_FRAC = 8;
  localparam int unsigned LUMA_W = PIX_W + LUMA_FRAC;
  localparam int unsigned INC_W = $clog2(LANES + 1);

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
  logic [INC_W-1:0] increment4[STATS_BINS];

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

  // Count into the fill bank
  logic [STATS_SUM_W-1:0] count[BANKS][STATS_BINS];
  logic [STATS_SUM_W-1:0] total[STATS_BINS];

  always_comb begin
    for (int bin = 0; bin < STATS_BINS; bin++) begin
      total[bin] = count[fill_bank][bin] + STATS_SUM_W'(increment4[bin]);
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int bin = 0; bin < STATS_BINS; bin++) begin
        if (rst || clear_bank[bank]) begin
          count[bank][bin] <= '0;
        end else if (fill_bank == $clog2(BANKS)'(bank) && increment4[bin] != '0) begin
          count[bank][bin] <= total[bin];
        end
      end
    end
  end

  // Select four bins for a readout word
  always_comb begin
    for (int part = 0; part < 4; part++) begin
      read_data[part] = count[read_bank][{read_word, 2'(part)}];
    end
  end

  assign busy = valid2 || valid3 || valid4;

endmodule
