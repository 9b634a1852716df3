// Two-port RAM wrapper, one read and one write

module klt_ram_1r1w #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 36
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // Refuse larger arrays because the platform has no usable two-port macro
  if (DEPTH * WIDTH > FLOP_LIMIT) begin : g_too_large
    $error("klt_ram_1r1w: %0d x %0d bits exceeds the flop limit", DEPTH, WIDTH);
  end

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
