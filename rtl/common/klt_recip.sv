// Pipelined 10-bit reciprocal

module klt_recip #(
    parameter int unsigned IN_W = 24
) (
    input  logic                    clk,
    input  logic                    en,
    input  logic [        IN_W-1:0] x,
    output logic [             9:0] mantissa,
    output logic [$clog2(IN_W)-1:0] exponent
);

  localparam int unsigned EXP_W = $clog2(IN_W);
  localparam int unsigned MANTISSA_W = 10;

  logic [EXP_W-1:0] lead;
  logic [IN_W-1:0] s1_x;
  logic [EXP_W-1:0] s1_lead;
  logic [EXP_W-1:0] shift;
  logic [MANTISSA_W-2:0] s2_index;
  logic [EXP_W-1:0] s2_lead;
  logic [MANTISSA_W-1:0] table_value;

  // Find the leading one; zero reads as one
  always_comb begin
    lead = '0;
    for (int unsigned position = 1; position < IN_W; position++) begin
      if (x[position]) lead = EXP_W'(position);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_x    <= x;
      s1_lead <= lead;
    end
  end

  // Normalize to a 10-bit mantissa, dropping the leading one
  assign shift = EXP_W'(IN_W - 1) - s1_lead;

  always_ff @(posedge clk) begin
    if (en) begin
      s2_index <= (MANTISSA_W - 1)'((s1_x << shift) >> (IN_W - MANTISSA_W));
      s2_lead  <= s1_lead;
    end
  end

  // Look up the reciprocal
  klt_recip_rom u_rom (
      .index(s2_index),
      .value(table_value)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      mantissa <= table_value;
      exponent <= s2_lead;
    end
  end

endmodule
