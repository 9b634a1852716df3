// Reset synchronizer

module klt_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst
);

  logic [1:0] stages;

  // Assert at once, release after two clock edges. This is the one
  // asynchronous reset of the design.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stages <= 2'b11;
    end else begin
      stages <= {stages[0], 1'b0};
    end
  end

  // Also follow the pin directly. A pin that is low from time zero gives the
  // simulator no falling edge, and the design must still reset at the first
  // clock edge. Release still waits for the two stages.
  assign rst = stages[1] || !rst_n;

endmodule
