// Skid buffer checker

module klt_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Output holds until taken. A synchronous reset pulse has already fallen
  // when disable iff looks at it, so the antecedent excludes the reset cycle.
  property output_held;
    @(posedge clk) disable iff (rst) !rst && out_valid && !out_ready |=> out_valid && $stable(
        out_data
    );
  endproperty

  a_out_stable :
  assert property (output_held)
  else $error("skid output changed before ready");

  // Producer holds until taken
  property input_held;
    @(posedge clk) disable iff (rst) !rst && in_valid && !in_ready |=> in_valid && $stable(
        in_data
    );
  endproperty

  a_in_stable :
  assert property (input_held)
  else $error("skid input changed before ready");

endmodule
