// Single-port RAM wrapper

module klt_ram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 39
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = 11;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;

    logic [PAD_W-1:0] wdata_padded;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROWS-1:0][PAD_W-1:0] row_rdata;

    assign wdata_padded = PAD_W'(wdata);

    // Split address into macro row and word
    if (ROWS > 1) begin : g_stack
      logic [ROW_W-1:0] read_row;

      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = ROW_W'(addr >> MACRO_ADDR_W);

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && (row == ROW_W'(row_index))),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end

endmodule
