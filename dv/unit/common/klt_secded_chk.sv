// SECDED round-trip checker

module klt_secded_chk #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = 7
) (
    input logic                      clk,
    input logic [        DATA_W-1:0] data,
    input logic [DATA_W+CHECK_W-1:0] flips,
    input logic [        DATA_W-1:0] decoded,
    input logic                      corrected,
    input logic                      uncorrectable
);

  // Clean words pass untouched
  a_clean :
  assert property (@(posedge clk) flips == '0 |-> decoded == data && !corrected && !uncorrectable)
  else $error("clean word changed or flagged");

  // Single flips are corrected
  a_single :
  assert property (@(posedge clk) $countones(
      flips
  ) == 1 |-> decoded == data && corrected && !uncorrectable)
  else $error("single flip not corrected");

  // Double flips are flagged
  a_double :
  assert property (@(posedge clk) $countones(flips) == 2 |-> uncorrectable && !corrected)
  else $error("double flip not flagged");

endmodule
