// Line-buffer order proof harness

module klt_linebuf_formal (
    input logic       clk,
    input logic       step,
    input logic       offer,
    input logic       begin_frame,
    input logic       abort,
    input logic       idle_clear,
    input logic [4:0] width_pick,
    input logic [3:0] height_pick
);

  localparam int unsigned K = 4;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned DEPTH = 32;
  localparam int unsigned SLOTS = K + 1;
  localparam int unsigned BELOW = (K + 1) / 2;
  localparam int unsigned SEL_W = $clog2(SLOTS + 1);
  localparam logic [SEL_W-1:0] BYPASS = SEL_W'(SLOTS);

  logic rst = 1'b1;
  logic in_frame;
  logic need_clear;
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

  // Rows held by each RAM, as the harness places them
  logic [2:0] ghost_next;
  logic [SLOTS-1:0] slot_held;
  logic [4:0] slot_row[SLOTS];
  logic [2:0] next_now;
  logic [SLOTS-1:0] held_now;
  logic [2:0] row_slot;
  logic [4:0] live_begun;
  logic [4:0] gen_begun;
  logic checking;

  logic out_valid;
  logic out_first;
  logic out_last;
  logic [K:0][WIDTH-1:0] out_data;
  logic corrected;
  logic uncorrectable;

  always_ff @(posedge clk) rst <= 1'b0;

  // Drive frames: rows of 1 to 32 words, heights K+1 to 15, free stalls,
  // gaps, clears before or with the first word, and aborts
  assign en = step;
  assign in_valid = in_frame && offer && !abort;
  assign in_first = (column == '0);
  assign in_last = (column == width_last);
  assign in_gen = (row >= height);
  assign clear = rst || abort || (!in_frame && idle_clear) ||
      (in_frame && need_clear && (offer || idle_clear));
  assign accept = en && in_valid;

  always_ff @(posedge clk) begin
    if (rst || abort) begin
      in_frame   <= 1'b0;
      need_clear <= 1'b0;
      column     <= '0;
      row        <= '0;
    end else if (!in_frame) begin
      if (begin_frame) begin
        in_frame   <= 1'b1;
        need_clear <= 1'b1;
        width_last <= width_pick;
        height     <= (height_pick < 4'(K + 1)) ? 5'(K + 1) : 5'(height_pick);
        column     <= '0;
        row        <= '0;
      end
    end else begin
      if (clear) need_clear <= 1'b0;
      if (accept) begin
        if (in_last) begin
          column <= '0;
          row    <= row + 1'b1;
          if (row == height + 5'(BELOW) - 1'b1) in_frame <= 1'b0;
        end else begin
          column <= column + 1'b1;
        end
      end
    end
  end

  function automatic logic [2:0] slot_back(logic [2:0] slot, int unsigned distance);
    return (int'(slot) >= distance) ? 3'(int'(slot) - distance) : 3'(int'(slot) + SLOTS - distance);
  endfunction

  assign next_now = clear ? '0 : ghost_next;
  assign held_now = clear ? '0 : slot_held;

  always_ff @(posedge clk) begin
    slot_held  <= held_now;
    ghost_next <= next_now;
    if (accept && in_first && !in_gen) begin
      slot_held[next_now] <= 1'b1;
      slot_row[next_now]  <= row;
      ghost_next          <= (next_now == 3'(K)) ? '0 : next_now + 1'b1;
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

  function automatic logic [4:0] reflect(logic signed [6:0] position, logic [4:0] rows);
    if (position < 0) return 5'(-position);
    if (position >= $signed({2'b00, rows}))
      return 5'($signed({2'b00, rows, 1'b0}) - 7'sd2 - position);
    return 5'(position);
  endfunction

  // Rows begun so far, counting the current row once its first word is taken
  always_comb begin
    if (column != '0) begin
      live_begun = in_gen ? height : row + 1'b1;
      gen_begun  = in_gen ? row - height + 1'b1 : '0;
    end else begin
      live_begun = in_gen ? height : row;
      gen_begun  = in_gen ? row - height : '0;
    end
    row_slot = (column != '0) ? slot_back(next_now, 1) : next_now;
  end

  assign checking = !rst && !abort && in_frame && (!need_clear || clear);

  // Harness bookkeeping
  always_comb begin
    if (!rst && in_frame) begin
      assert (height >= 5'(K + 1) && height <= 5'd15);
      assert (row < height + 5'(BELOW));
      assert (column <= width_last);
      assert (!need_clear || (row == '0 && column == '0));
    end
    if (!rst) begin
      assert (ghost_next < 3'(SLOTS));
      assert (u_dut.next_slot < 3'(SLOTS));
      assert (u_dut.live_count <= 3'(K + 1));
      assert (u_dut.gen_count <= 2'(BELOW));
    end
  end

  // Row state of the controller against the rows the harness has placed
  always_comb begin
    if (checking) begin
      assert (u_dut.live_base == ((live_begun > 5'(K + 1)) ? 3'(K + 1) : 3'(live_begun)));
      assert (u_dut.gen_base == 2'(gen_begun));
      assert (u_dut.slot_base == next_now);
      assert (u_dut.flags_base == held_now);
      if (column != '0) assert (u_dut.column == column);
      for (int unsigned distance = 1; distance <= SLOTS; distance++) begin
        if (distance <= int'(live_begun)) begin
          assert (held_now[slot_back(next_now, distance)]);
          assert (slot_row[slot_back(next_now, distance)] == live_begun - 5'(distance));
        end else begin
          assert (!held_now[slot_back(next_now, distance)]);
        end
      end
    end
  end

  // Every window row comes from the RAM that holds it, or from the input
  always_comb begin
    logic [4:0] expected;
    logic [SLOTS-1:0] selected;
    if (checking) begin
      assert (u_dut.word_addr == column);
      assert ((u_dut.word_selected & u_dut.word_write) == '0);
      assert ((u_dut.word_selected & ~u_dut.word_flags) == '0);
      assert (u_dut.word_output == (row >= 5'(BELOW)));
      if (in_gen)
        assert (u_dut.word_write == '0);
        else assert (u_dut.word_write == (SLOTS'(1) << row_slot));
      selected = '0;
      if (u_dut.word_output) begin
        for (int unsigned index = 0; index <= K; index++) begin
          expected = reflect($signed({2'b00, row}) - 7'(K) + 7'(index), height);
          if (u_dut.word_select[index] == BYPASS) begin
            assert (!in_gen && expected == row);
          end else begin
            assert (u_dut.word_select[index] < SEL_W'(SLOTS));
            assert (held_now[u_dut.word_select[index]]);
            assert (slot_row[u_dut.word_select[index]] == expected);
            selected[u_dut.word_select[index]] = 1'b1;
          end
        end
      end
      assert (u_dut.word_selected == selected);
    end
  end

endmodule
