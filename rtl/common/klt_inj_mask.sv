// Fault injection flip for one protected store

module klt_inj_mask
  import klt_pkg::*;
#(
    parameter int unsigned CODE_W = 40,
    parameter inj_target_e TARGET = INJ_ELASTIC
) (
    input  logic                  clk,
    input  logic                  rst,
    input  inj_req_t              inj,
    input  logic                  write,
    output logic     [CODE_W-1:0] mask,
    output logic                  done
);

  logic spent;
  logic armed;
  logic [CODE_W-1:0] flips;

  assign armed = inj.arm && inj.target == TARGET && !spent;

  // Build the flip; a second bit past the codeword falls away
  always_comb begin
    flips = '0;
    for (int unsigned position = 0; position < CODE_W; position++) begin
      if (INJ_BIT_W'(position) == inj.bit_index) begin
        flips[position] = 1'b1;
      end
      if (position > 0 && INJ_BIT_W'(position - 1) == inj.bit_index) begin
        flips[position] = inj.double_flip;
      end
    end
  end

  assign mask = armed ? flips : '0;
  assign done = armed && write;

  // Flip one word per arming
  always_ff @(posedge clk) begin
    if (rst || !inj.arm) begin
      spent <= 1'b0;
    end else if (done) begin
      spent <= 1'b1;
    end
  end

endmodule
