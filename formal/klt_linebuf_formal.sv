// Line-buffer order proof harness

module klt_linebuf_formal (
    input logic       clk,
    input logic       step,
    input logic       offer,
    input logic       begin_frame,
    input logic       abort,
    input logic       early_clear,
    input logic [4:0] width_pick,
    input logic [3:0] height_pick
);

  localparam int unsigned K = 4;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned DEPTH = 32;
  localparam int unsigned SLOTS = K + 1;
  localparam int unsigned BELOW = (K + 1) / 2;
  localparam int unsigned ABOVE = K / 2;
  localparam int unsigned SEL_W = $clog2(SLOTS + 1);
  localparam logic [SEL_W-1:0] BYPASS = SEL_W'(SLOTS);

  logic rst = 1'b1;
  logic in_frame;
  logic [4:0] width_last;
  logic [4:0] height;
  logic [4:0] column;
  logic [4:0] row;
  logic clear;
  logic en;
  logic in_valid;
  logic in_first;
  logic in_last;
  logic in_gen;
  logic accept;
  logic [SLOTS-1:0] row_write;
  logic [4:0] slot_row[SLOTS];
  logic [SLOTS-1:0] slot_held;

  logic out_valid;
  logic out_first;
  logic out_last;
  logic [K:0][WIDTH-1:0] out_data;
  logic corrected;
  logic uncorrectable;

  always_ff @(posedge clk) rst <= 1'b0;

  // Frame driver: rows of 1 to 32 words, heights K+1 to 15, free stalls and aborts
  assign en = step;
  assign in_valid = in_frame && offer && !abort;
  assign in_first = (column == '0);
  assign in_last = (column == width_last);
  assign in_gen = (row >= height);
  assign clear = rst || abort || (!in_frame && begin_frame && !early_clear) ||
      (!in_frame && early_clear);
  assign accept = en && in_valid;

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      in_frame <= 1'b0;
      column   <= '0;
      row      <= '0;
    end else if (!in_frame) begin
      if (begin_frame) begin
        in_frame   <= 1'b1;
        width_last <= width_pick;
        height     <= (height_pick < 4'(K + 1)) ? 5'(K + 1) : 5'(height_pick);
        column     <= '0;
        row        <= '0;
      end
    end else if (accept) begin
      if (in_last) begin
        column <= '0;
        row    <= row + 1'b1;
        if (row == height + 5'(BELOW) - 1'b1) in_frame <= 1'b0;
      end else begin
        column <= column + 1'b1;
      end
    end
  end

  klt_linebuf #(
      .K    (K),
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .clear        (clear),
      .en           (en),
      .in_valid     (in_valid),
      .in_first     (in_first),
      .in_last      (in_last),
      .in_gen       (in_gen),
      .in_data      ('0),
      .inject       ('0),
      .out_valid    (out_valid),
      .out_first    (out_first),
      .out_last     (out_last),
      .out_data     (out_data),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Follow which frame row each RAM holds
  always_ff @(posedge clk) begin
    if (clear) begin
      slot_held <= '0;
    end
    if (accept && in_first && !in_gen) begin
      row_write <= u_dut.word_write;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (u_dut.word_write[slot]) begin
          slot_row[slot]  <= row;
          slot_held[slot] <= 1'b1;
        end
      end
    end
  end

  function automatic logic [4:0] reflect(int signed position, logic [4:0] rows);
    if (position < 0) return 5'(-position);
    if (position >= int'(rows)) return 5'(2 * (int'(rows) - 1) - position);
    return 5'(position);
  endfunction

  // Every window row comes from the RAM that holds it, or from the input
  always_comb begin
    logic [4:0] expected;
    if (!rst && accept) begin
      assert (u_dut.word_addr == column);
      assert ((u_dut.word_selected & u_dut.word_write) == '0);
      assert ((u_dut.word_selected & ~u_dut.word_flags) == '0);
      assert (u_dut.word_output == (row >= 5'(BELOW)));
      if (in_gen) assert (u_dut.word_write == '0);
      if (!in_gen && !in_first) assert (u_dut.word_write == row_write);
      if (!in_gen) assert (u_dut.word_write != '0 && (u_dut.word_write & (u_dut.word_write - 1'b1)) == '0);
      if (u_dut.word_output) begin
        for (int unsigned index = 0; index <= K; index++) begin
          expected = reflect(int'(row) - int'(K) + int'(index), height);
          if (u_dut.word_select[index] == BYPASS) begin
            assert (!in_gen && expected == row);
          end else begin
            assert (slot_held[u_dut.word_select[index]]);
            assert (slot_row[u_dut.word_select[index]] == expected);
          end
        end
      end
    end
  end

endmodule
