// Noise filter weight lookup

module klt_tnr_weight
  import klt_pkg::*;
#(
    parameter int unsigned LEVEL_W = 8
) (
    input  logic                                clk,
    input  logic                                en,
    input  logic [TNR_ENTRIES-1:0][TNR_K_W-1:0] entries,
    input  logic [    LEVEL_W-1:0]              level,
    output logic [    TNR_K_W-1:0]              k
);

  localparam int unsigned FRACTION_W = 4;
  localparam int unsigned INDEX_W = LEVEL_W - FRACTION_W;
  localparam int unsigned PART_W = TNR_K_W + FRACTION_W;
  localparam int unsigned STEPS = 1 << FRACTION_W;
  localparam logic [TNR_K_W-1:0] K_ONE = TNR_K_W'(TNR_K_ONE);

  logic [   INDEX_W-1:0] index;
  logic [     INDEX_W:0] next_index;
  logic [FRACTION_W-1:0] fraction;
  logic [   TNR_K_W-1:0] low;
  logic [   TNR_K_W-1:0] high;
  logic [    PART_W-1:0] low_part;
  logic [    PART_W-1:0] high_part;
  logic [      PART_W:0] total;

  // Pick the two entries around the level, each at most 256
  assign index = level[LEVEL_W-1:FRACTION_W];
  assign next_index = {1'b0, index} + 1'b1;
  assign fraction = level[FRACTION_W-1:0];

  always_comb begin
    low  = entries[index];
    high = entries[next_index];
    if (low > K_ONE) low = K_ONE;
    if (high > K_ONE) high = K_ONE;
  end

  // Weigh both entries
  always_ff @(posedge clk) begin
    if (en) begin
      low_part  <= PART_W'(low) * PART_W'(STEPS - fraction);
      high_part <= PART_W'(high) * PART_W'(fraction);
    end
  end

  // Round the sum to the weight
  assign total = (PART_W + 1)'(low_part) + (PART_W + 1)'(high_part) + (PART_W + 1)'(STEPS / 2);

  always_ff @(posedge clk) begin
    if (en) begin
      k <= TNR_K_W'(total >> FRACTION_W);
    end
  end

endmodule
