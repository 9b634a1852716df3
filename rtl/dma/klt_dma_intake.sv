// DMA input buffer

module klt_dma_intake #(
    parameter int unsigned WIDTH = 20
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic             in_sof,
    input  logic [WIDTH-1:0] in_data,
    input  logic             purge,
    output logic             out_valid,
    input  logic             out_ready,
    output logic             out_sof,
    output logic [WIDTH-1:0] out_data
);

  logic             spare_valid;
  logic             spare_sof;
  logic [WIDTH-1:0] spare_data;
  logic             accept;
  logic             head_free;
  logic             head_valid_next;
  logic             head_sof_next;
  logic             spare_valid_next;
  logic             spare_sof_next;

  assign accept    = in_valid && in_ready;
  assign head_free = !out_valid || out_ready;

  // Move beats up, then purge
  // An abort always names the newest frame, so a SOF held here at an abort
  // starts the aborted frame. Drop it and every beat behind it, and keep the
  // beats ahead of it, which close an earlier frame.
  always_comb begin
    head_valid_next  = out_valid;
    head_sof_next    = out_sof;
    spare_valid_next = spare_valid;
    spare_sof_next   = spare_sof;
    if (head_free) begin
      head_valid_next  = spare_valid || accept;
      head_sof_next    = spare_valid ? spare_sof : in_sof;
      spare_valid_next = 1'b0;
    end else if (accept) begin
      spare_valid_next = 1'b1;
      spare_sof_next   = in_sof;
    end
    if (purge) begin
      if (head_valid_next && head_sof_next) begin
        head_valid_next  = 1'b0;
        spare_valid_next = 1'b0;
      end else if (spare_valid_next && spare_sof_next) begin
        spare_valid_next = 1'b0;
      end
    end
  end

  // Ready comes straight from a flop
  always_ff @(posedge clk) begin
    if (rst) begin
      in_ready    <= 1'b0;
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      in_ready    <= !spare_valid_next;
      out_valid   <= head_valid_next;
      spare_valid <= spare_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      out_sof  <= head_sof_next;
      out_data <= spare_valid ? spare_data : in_data;
    end
    if (accept && !head_free) begin
      spare_sof  <= in_sof;
      spare_data <= in_data;
    end
  end

endmodule
