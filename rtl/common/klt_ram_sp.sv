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
  localparam int unsigned KINDS = 9;

  // Macro outlines from the platform LEF files, in units of 10 nm
  localparam int unsigned HALO = 200;
  localparam longint unsigned MARGIN = 2 * HALO;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_t;

  localparam macro_t MACROS[KINDS] = '{
      '{depth: 64, width: 21, size_x: 551, size_y: 1120},
      '{depth: 64, width: 25, size_x: 1311, size_y: 600},
      '{depth: 64, width: 28, size_x: 1463, size_y: 600},
      '{depth: 128, width: 64, size_x: 1672, size_y: 2160},
      '{depth: 256, width: 32, size_x: 836, size_y: 4200},
      '{depth: 256, width: 34, size_x: 893, size_y: 4200},
      '{depth: 64, width: 256, size_x: 3325, size_y: 4680},
      '{depth: 256, width: 256, size_x: 3325, size_y: 8400},
      '{depth: 2048, width: 39, size_x: 2033, size_y: 16660}
  };

  // Pick the macro with the least area including halo, then fewer macros
  function automatic int unsigned pick_macro();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned best_count;
    int unsigned count;
    int unsigned best;
    best = 0;
    best_area = '1;
    best_count = '1;
    for (int kind = 0; kind < KINDS; kind++) begin
      count = ((DEPTH + MACROS[kind].depth - 1) / MACROS[kind].depth) *
          ((WIDTH + MACROS[kind].width - 1) / MACROS[kind].width);
      area = longint'(count) * (longint'(MACROS[kind].size_x) + MARGIN) *
          (longint'(MACROS[kind].size_y) + MARGIN);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best = kind;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_macro();
  localparam int unsigned MACRO_DEPTH = MACROS[KIND].depth;
  localparam int unsigned MACRO_WIDTH = MACROS[KIND].width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;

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

  end else begin : g_tiles

    logic [PAD_W-1:0] wdata_padded;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROWS-1:0][PAD_W-1:0] row_rdata;
    logic [ROWS-1:0] row_select;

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

      // Select by compare so an unused row number reads row 0
      always_comb begin
        rdata = row_rdata[0][WIDTH-1:0];
        for (int index = 1; index < ROWS; index++) begin
          if (read_row == ROW_W'(index)) rdata = row_rdata[index][WIDTH-1:0];
        end
      end
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_select
      assign row_select[row_index] = en && (row == ROW_W'(row_index));
    end

  end

  // Place the chosen macro. Every alternative carries the same block name so
  // a stored bit has the same path whichever macro is chosen.
  if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 0) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 1) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 2) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 3) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 4) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 5) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 6) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 7) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else if (DEPTH * WIDTH > FLOP_LIMIT && KIND == 8) begin : g_macros
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (g_tiles.row_select[row_index]),
            .we_in  (we),
            .addr_in(g_tiles.macro_addr),
            .wd_in  (g_tiles.wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (g_tiles.row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
