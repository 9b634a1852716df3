// SECDED proof harness

module klt_secded_formal #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = 7
) (
    input logic [        DATA_W-1:0] data,
    input logic [DATA_W+CHECK_W-1:0] flips
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [CODE_W-1:0] code;
  logic [DATA_W-1:0] decoded;
  logic corrected;
  logic uncorrectable;
  int unsigned weight;

  klt_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  klt_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code         (code ^ flips),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Count flipped bits
  always_comb begin
    weight = 0;
    for (int unsigned position = 0; position < CODE_W; position++) begin
      weight += int'(flips[position]);
    end
  end

  // Clean, single and double flips
  always_comb begin
    if (weight == 0) assert (decoded == data && !corrected && !uncorrectable);
    if (weight == 1) assert (decoded == data && corrected && !uncorrectable);
    if (weight == 2) assert (uncorrectable && !corrected);
  end

endmodule
