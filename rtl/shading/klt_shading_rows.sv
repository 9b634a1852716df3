// Row-gain engine for one row parity

module klt_shading_rows
  import klt_pkg::*;
#(
    parameter logic        PARITY      = 1'b0,
    parameter int unsigned WORD_ADDR_W = 10
) (
    input  logic                                                     clk,
    input  logic                                                     rst,
    input  logic [            7:0]                                   cell_h,
    input  logic [           15:0]                                   step_y,
    input  logic                                                     frame_start,
    input  logic                                                     swap,
    input  logic                                                     next,
    output logic                                                     read_en,
    output logic [WORD_ADDR_W-1:0]                                   read_word,
    input  logic [            1:0][2*SHD_GAIN_W-1:0]                 read_data,
    output logic                                                     busy,
    output logic                                                     ready,
    output logic [            1:0][    SHD_GRID-1:0][SHD_GAIN_W-1:0] gains
);

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned GX_W = 6;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(2 * 17 - 1);
  localparam logic [4:0] LAST_CELL = 5'd31;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned PRODUCT_W = SHD_GAIN_W + 2 + FRAC_W;
  localparam int unsigned OY_HALF_W = OFFSET_W / 2;
  localparam int unsigned FRACTION_PART_W = OY_HALF_W + FRAC_W;

  typedef logic [SHD_GAIN_W-1:0] gain_t;

  typedef struct packed {
    logic            valid;
    logic [GX_W-1:0] gx;
    gain_t           top;
    gain_t           bottom;
  } item_t;

  // Row position
  logic [4:0] gy;
  logic [OFFSET_W-1:0] oy;
  logic [OFFSET_W:0] oy_step;
  logic [FRAC_W-1:0] fy;
  logic [WORD_ADDR_W-1:0] top_word;
  logic [WORD_ADDR_W-1:0] bottom_word;

  // Pass control
  logic setup;
  logic reading;
  logic [INDEX_W-1:0] index;
  logic [1:0] data_valid;
  logic [1:0][INDEX_W-1:0] data_index;
  logic bank;

  // Word pairing
  logic [1:0][2*SHD_GAIN_W-1:0] top_hold;
  gain_t [1:0] top_prev_high;
  gain_t [1:0] bottom_prev_high;
  item_t [1:0] pending;
  item_t [1:0] item_low;
  item_t [1:0] item_high;
  item_t [1:0] multiply_in;
  item_t [1:0] paired;

  // Interpolation
  logic multiply_valid;
  logic [GX_W-1:0] multiply_gx;
  gain_t [1:0] multiply_top;
  logic signed [PRODUCT_W-1:0] product[2];
  gain_t [1:0][SHD_GRID-1:0] store[2];
  logic signed [SHD_GAIN_W:0] paired_difference[2];
  logic [FRACTION_PART_W-1:0] fraction_low;
  logic [FRACTION_PART_W-1:0] fraction_high;
  logic [2*FRAC_W-1:0] fraction_product;

  // Step the row position by two rows
  assign oy_step = {1'b0, oy} + (OFFSET_W + 1)'(2);

  always_ff @(posedge clk) begin
    if (frame_start) begin
      gy <= '0;
      oy <= OFFSET_W'(PARITY);
    end else if (next) begin
      if (oy_step >= {5'b0, cell_h} && gy != LAST_CELL) begin
        gy <= gy + 1'b1;
        oy <= OFFSET_W'(oy_step - {5'b0, cell_h});
      end else begin
        oy <= OFFSET_W'(oy_step);
      end
    end
  end

  // Run one pass: a setup cycle, then 34 reads
  always_ff @(posedge clk) begin
    if (rst) begin
      setup   <= 1'b0;
      reading <= 1'b0;
      busy    <= 1'b0;
      ready   <= 1'b0;
      bank    <= 1'b0;
      index   <= '0;
    end else begin
      if (frame_start || next) begin
        setup <= 1'b1;
        busy  <= 1'b1;
        if (frame_start) ready <= 1'b0;
      end else if (setup) begin
        setup   <= 1'b0;
        reading <= 1'b1;
        index   <= '0;
      end else if (reading) begin
        index <= index + 1'b1;
        if (index == LAST_INDEX) reading <= 1'b0;
      end
      if (multiply_valid && multiply_gx == GX_W'(SHD_GRID - 1)) begin
        busy  <= 1'b0;
        ready <= 1'b1;
      end
      if (swap) begin
        bank  <= !bank;
        ready <= 1'b0;
      end
    end
  end

  // Form the row fraction from two partial products of the offset halves,
  // registered in the setup cycle and added in the first read cycle. The
  // multiply stage reads it only after the grid read latency.
  always_ff @(posedge clk) begin
    if (setup) begin
      fraction_low <= FRACTION_PART_W'(oy[OY_HALF_W-1:0]) * FRACTION_PART_W'(step_y);
      fraction_high <= FRACTION_PART_W'(oy[OFFSET_W-1:OY_HALF_W]) * FRACTION_PART_W'(step_y);
      top_word <= WORD_ADDR_W'(({5'b0, gy, 5'b0} + {10'b0, gy}) >> 1);
      bottom_word <= WORD_ADDR_W'(({5'b0, gy, 5'b0} + {10'b0, gy} + 15'd33) >> 1);
    end
  end

  assign fraction_product = (2 * FRAC_W)'(fraction_low) + ((2 * FRAC_W)'(fraction_high) << OY_HALF_W);

  always_ff @(posedge clk) begin
    if (reading && index == '0) begin
      fy <= (fraction_product[2*FRAC_W-1:FRAC_W] != '0) ? '1 : fraction_product[FRAC_W-1:0];
    end
  end

  assign read_en = reading;
  assign read_word = index[0] ? bottom_word + WORD_ADDR_W'(index[INDEX_W-1:1])
                              : top_word + WORD_ADDR_W'(index[INDEX_W-1:1]);

  // Follow the two-cycle read latency of the grid
  always_ff @(posedge clk) begin
    if (rst) begin
      data_valid <= '0;
    end else begin
      data_valid <= {data_valid[0], reading};
    end
  end

  always_ff @(posedge clk) begin
    data_index <= {data_index[0], index};
  end

  // Pair top and bottom gains of one grid column. Rows start on a word
  // boundary for even gy only, because a grid row has 33 points.
  always_comb begin
    logic [INDEX_W-2:0] k;
    k = data_index[1][INDEX_W-1:1];
    for (int column = 0; column < 2; column++) begin
      item_low[column].valid  = (k != '0);
      item_low[column].gx     = GX_W'(2 * k - 1);
      item_high[column].valid = 1'b1;
      item_high[column].gx    = GX_W'(2 * k);
      if (!gy[0]) begin
        item_low[column].top     = top_prev_high[column];
        item_low[column].bottom  = read_data[column][SHD_GAIN_W-1:0];
        item_high[column].top    = top_hold[column][SHD_GAIN_W-1:0];
        item_high[column].bottom = read_data[column][2*SHD_GAIN_W-1:SHD_GAIN_W];
      end else begin
        item_low[column].top     = top_hold[column][SHD_GAIN_W-1:0];
        item_low[column].bottom  = bottom_prev_high[column];
        item_high[column].top    = top_hold[column][2*SHD_GAIN_W-1:SHD_GAIN_W];
        item_high[column].bottom = read_data[column][SHD_GAIN_W-1:0];
      end
      multiply_in[column] = (data_valid[1] && data_index[1][0]) ? item_low[column] : pending[column];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int column = 0; column < 2; column++) begin
        if (data_valid[1] && data_index[1][0]) begin
          pending[column] <= item_high[column];
        end else begin
          pending[column].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid[1]) begin
      for (int column = 0; column < 2; column++) begin
        if (!data_index[1][0]) begin
          top_prev_high[column] <= top_hold[column][2*SHD_GAIN_W-1:SHD_GAIN_W];
          top_hold[column] <= read_data[column];
        end else begin
          bottom_prev_high[column] <= read_data[column][2*SHD_GAIN_W-1:SHD_GAIN_W];
        end
      end
    end
  end

  // Register the paired gains and their difference, because the decoder sits
  // before the pairing. The difference is taken here to keep the subtract
  // out of the multiply stage.
  always_ff @(posedge clk) begin
    if (rst) begin
      paired <= '0;
    end else begin
      paired <= multiply_in;
    end
  end

  always_ff @(posedge clk) begin
    for (int column = 0; column < 2; column++) begin
      paired_difference[column] <= $signed({1'b0, multiply_in[column].bottom}) -
          $signed({1'b0, multiply_in[column].top});
    end
  end

  // Multiply the difference by the row fraction
  always_ff @(posedge clk) begin
    if (rst) begin
      multiply_valid <= 1'b0;
    end else begin
      multiply_valid <= paired[0].valid;
    end
  end

  always_ff @(posedge clk) begin
    multiply_gx <= paired[0].gx;
    for (int column = 0; column < 2; column++) begin
      multiply_top[column] <= paired[column].top;
      product[column] <= paired_difference[column] * $signed({1'b0, fy});
    end
  end

  // Round and store in the idle bank
  always_ff @(posedge clk) begin
    if (multiply_valid) begin
      for (int column = 0; column < 2; column++) begin
        store[!bank][column][multiply_gx] <=
            gain_t'($signed({{(PRODUCT_W - SHD_GAIN_W) {1'b0}}, multiply_top[column]}) +
                    ($signed(product[column] + PRODUCT_W'(32768)) >>> FRAC_W));
      end
    end
  end

  assign gains = store[bank];

endmodule
