// Pass-1 horizontal window

module klt_cdiff_window1
  import klt_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst,
    input  logic                                                        clear,
    input  logic                                                        en,
    input  logic   [    PAIR_W-1:0]                                     last_column,
    input  bayer_e                                                      bayer,
    input  logic                                                        word_valid,
    input  logic                                                        word_first,
    input  logic   [CD_P1_ROWS-1:0][2*CD_P1_PIX_W-1:0]                  word_data,
    input  logic                                                        tail,
    input  logic                                                        gen,
    input  logic                                                        gen_first,
    output logic                                                        out_valid,
    output logic                                                        out_gen,
    output logic                                                        out_first,
    output logic                                                        out_last,
    output logic                                                        out_lane,
    output logic                                                        out_red,
    output logic   [CD_P1_ROWS-1:0][   CD_P1_ROWS-1:0][CD_P1_PIX_W-1:0] out_window
);

  localparam int unsigned PAIRS = 5;
  localparam int unsigned REACH = CD_P1_ROWS / 2;
  localparam int unsigned SLOT_W = PAIR_W + 1;

  typedef logic [CD_P1_ROWS-1:0][2*CD_P1_PIX_W-1:0] column_t;

  // Shift the pair columns
  column_t [PAIRS-1:0] columns;
  logic [SLOT_W-1:0] slot;
  logic row_active;
  logic row_gen;
  logic row_odd;
  logic [SLOT_W-1:0] slot_now;
  logic emit;

  assign slot_now = (word_valid && word_first) || (gen && gen_first) ? '0 : slot;
  assign emit = (word_valid || gen || (tail && row_active)) && slot_now >= SLOT_W'(2);

  always_ff @(posedge clk) begin
    if (en && (word_valid || (tail && row_active))) begin
      columns <= {word_data, columns[PAIRS-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      slot       <= '0;
      row_active <= 1'b0;
      row_gen    <= 1'b0;
      row_odd    <= 1'b0;
    end else if (en) begin
      if (word_valid || gen || (tail && row_active)) begin
        slot <= slot_now + 1'b1;
      end
      if (word_valid && word_first) begin
        row_active <= 1'b1;
        row_gen    <= 1'b0;
      end else if (gen && gen_first) begin
        row_active <= 1'b1;
        row_gen    <= 1'b1;
      end
      if (tail && row_active && slot_now == SLOT_W'(last_column) + SLOT_W'(2)) begin
        row_active <= 1'b0;
        if (!row_gen) row_odd <= !row_odd;
      end
    end
  end

  // Register the pair position
  logic a_valid;
  logic a_gen;
  logic a_odd;
  logic a_left0;
  logic a_left1;
  logic a_right1;
  logic a_right0;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      a_valid <= 1'b0;
    end else if (en) begin
      a_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      a_gen    <= row_gen || gen;
      a_odd    <= row_odd;
      a_left0  <= slot_now == SLOT_W'(2);
      a_left1  <= slot_now == SLOT_W'(3);
      a_right1 <= slot_now == SLOT_W'(last_column) + SLOT_W'(1);
      a_right0 <= slot_now == SLOT_W'(last_column) + SLOT_W'(2);
    end
  end

  // Mirror the columns and centre the window on the red or blue pixel
  cfa_e site0;
  logic lane;

  assign site0 = cfa_at(bayer, a_odd, 1'b0);
  assign lane  = (site0 == CFA_GR) || (site0 == CFA_GB);

  function automatic int mirror(int offset, logic left0, logic left1, logic right1, logic right0);
    if (left0 && offset < 0) return -offset;
    if (left1 && offset < -2) return -4 - offset;
    if (right0 && offset >= 2) return 2 - offset;
    if (right1 && offset >= 4) return 6 - offset;
    return offset;
  endfunction

  logic [CD_P1_ROWS-1:0][CD_P1_ROWS-1:0][CD_P1_PIX_W-1:0] window;

  always_comb begin
    int offset;
    int source;
    for (int col = 0; col < CD_P1_ROWS; col++) begin
      offset = mirror(col - REACH + int'(lane), a_left0, a_left1, a_right1, a_right0);
      source = offset + 4;
      for (int row = 0; row < CD_P1_ROWS; row++) begin
        window[row][col] = '0;
        for (int pair = 0; pair < PAIRS; pair++) begin
          for (int half = 0; half < 2; half++) begin
            if (source == 2 * pair + half) begin
              window[row][col] = columns[pair][row][half*CD_P1_PIX_W+:CD_P1_PIX_W];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      out_valid <= 1'b0;
    end else if (en) begin
      out_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_gen    <= a_gen;
      out_first  <= a_left0;
      out_last   <= a_right0;
      out_lane   <= lane;
      out_red    <= cfa_at(bayer, a_odd, lane) == CFA_R;
      out_window <= window;
    end
  end

endmodule
