// Two-entry skid buffer

module klt_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             accept;

  assign accept = in_valid && in_ready;

  // Ready comes straight from a flop
  always_ff @(posedge clk) begin
    if (rst) begin
      in_ready   <= 1'b0;
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (!out_valid || out_ready) begin
        out_valid  <= skid_valid || accept;
        skid_valid <= 1'b0;
        in_ready   <= 1'b1;
      end else if (accept) begin
        skid_valid <= 1'b1;
        in_ready   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!out_valid || out_ready) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    if (accept && out_valid && !out_ready) begin
      skid_data <= in_data;
    end
  end

endmodule
