// SECDED encoder

module klt_secded_enc #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = 7
) (
    input  logic [        DATA_W-1:0] data,
    output logic [DATA_W+CHECK_W-1:0] code
);

  localparam klt_secded_pkg::columns_t COLUMNS = klt_secded_pkg::hsiao_columns(DATA_W, CHECK_W);

  logic [CHECK_W-1:0] check;

  // Form check bits
  always_comb begin
    check = '0;
    for (int unsigned column = 0; column < DATA_W; column++) begin
      check ^= COLUMNS[column][CHECK_W-1:0] & {CHECK_W{data[column]}};
    end
  end

  assign code = {check, data};

endmodule
