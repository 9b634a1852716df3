// SECDED decoder

module klt_secded_dec #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = 7
) (
    input  logic [DATA_W+CHECK_W-1:0] code,
    output logic [        DATA_W-1:0] data,
    output logic                      corrected,
    output logic                      uncorrectable
);

  localparam klt_secded_pkg::columns_t COLUMNS = klt_secded_pkg::hsiao_columns(DATA_W, CHECK_W);

  logic [ DATA_W-1:0] received;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_flip;

  assign received = code[DATA_W-1:0];

  // Compute syndrome
  always_comb begin
    syndrome = code[DATA_W+CHECK_W-1:DATA_W];
    for (int unsigned column = 0; column < DATA_W; column++) begin
      syndrome ^= COLUMNS[column][CHECK_W-1:0] & {CHECK_W{received[column]}};
    end
  end

  // Match data columns
  always_comb begin
    for (int unsigned column = 0; column < DATA_W; column++) begin
      flip[column] = (syndrome == COLUMNS[column][CHECK_W-1:0]);
    end
  end

  // Match check columns
  always_comb begin
    check_flip = 1'b0;
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check_flip |= (syndrome == CHECK_W'(1 << row));
    end
  end

  assign data = received ^ flip;
  assign corrected = |flip || check_flip;
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
