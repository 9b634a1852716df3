// Injection request host

module klt_tb_injection
  import klt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic done,
    output inj_req_t request
);

  int unsigned reports;
  int unsigned errors;
  logic drop;

  // Drop the request in the cycle after its report, as the register block does
  always @(posedge clk) begin
    if (rst) begin
      drop <= 1'b0;
    end else begin
      drop <= done;
      if (drop) request.arm <= 1'b0;
      if (done) begin
        reports++;
        if (!request.arm) begin
          $error("injection reported while not armed");
          errors++;
        end
      end
    end
  end

  function automatic void clear();
    request = '0;
    reports = 0;
    errors  = 0;
  endfunction

  function automatic void arm(input inj_target_e target, input int bit_index,
                              input bit double_flip);
    request.target = target;
    request.bit_index = INJ_BIT_W'(bit_index);
    request.double_flip = double_flip;
    request.arm = 1'b1;
  endfunction

  function automatic void disarm();
    request.arm = 1'b0;
  endfunction

  // Check the reports since the last restart. An applied request has
  // dropped ARM, and a request for another store must still hold it.
  function automatic void check(input string what, input int unsigned expected);
    if (reports != expected || request.arm !== (expected == 0)) begin
      $error("%s: injection reported %0d times, arm %b", what, reports, request.arm);
      errors++;
    end
  endfunction

  function automatic void restart();
    reports = 0;
  endfunction

endmodule
