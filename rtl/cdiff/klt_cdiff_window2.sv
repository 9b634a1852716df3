// Pass-2 horizontal window

module klt_cdiff_window2
  import klt_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst,
    input  logic                                                        clear,
    input  logic                                                        en,
    input  bayer_e                                                      bayer,
    input  logic                                                        word_valid,
    input  logic                                                        word_first,
    input  logic                                                        word_last,
    input  logic   [CD_P2_ROWS-1:0][2*CD_P2_PIX_W-1:0]                  word_data,
    output logic                                                        out_valid,
    output logic                                                        out_sof,
    output logic                                                        out_eol,
    output logic                                                        out_lane,
    output logic   [CD_P2_ROWS-1:0][   CD_P2_ROWS-1:0][CD_P2_PIX_W-1:0] out_window,
    output logic                                                        tail_blocked
);

  localparam int unsigned PAIRS = 3;
  localparam int unsigned SLOT_W = PAIR_W + 1;

  typedef logic [CD_P2_ROWS-1:0][2*CD_P2_PIX_W-1:0] column_t;

  // Shift the pair columns
  column_t [PAIRS-1:0] columns;
  logic [SLOT_W-1:0] slot;
  logic tail_pending;
  logic row_odd;
  logic first_row;
  logic [SLOT_W-1:0] slot_now;
  logic tail;
  logic emit;

  assign slot_now = word_first ? '0 : slot;
  assign tail = !word_valid && tail_pending;
  assign emit = (word_valid && slot_now != '0) || tail;
  assign tail_blocked = word_valid && tail_pending;

  always_ff @(posedge clk) begin
    if (en && (word_valid || tail)) begin
      columns <= {word_data, columns[PAIRS-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      slot         <= '0;
      tail_pending <= 1'b0;
      row_odd      <= 1'b0;
      first_row    <= 1'b1;
    end else if (en) begin
      if (word_valid) begin
        slot <= slot_now + 1'b1;
        if (word_last) tail_pending <= 1'b1;
      end else if (tail) begin
        tail_pending <= 1'b0;
        row_odd      <= !row_odd;
        first_row    <= 1'b0;
      end
    end
  end

  // Register the pair position
  logic a_valid;
  logic a_odd;
  logic a_first_row;
  logic a_left0;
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
      a_odd       <= row_odd;
      a_first_row <= first_row;
      a_left0     <= word_valid && slot_now == SLOT_W'(1);
      a_right0    <= tail;
    end
  end

  // Mirror the columns and centre the window on the green pixel
  cfa_e site0;
  logic lane;

  assign site0 = cfa_at(bayer, a_odd, 1'b0);
  assign lane  = !((site0 == CFA_GR) || (site0 == CFA_GB));

  logic [CD_P2_ROWS-1:0][CD_P2_ROWS-1:0][CD_P2_PIX_W-1:0] window;

  always_comb begin
    int offset;
    int source;
    for (int col = 0; col < CD_P2_ROWS; col++) begin
      offset = col - 1 + int'(lane);
      if (a_left0 && offset < 0) offset = -offset;
      if (a_right0 && offset >= 2) offset = 2 - offset;
      source = offset + 2;
      for (int row = 0; row < CD_P2_ROWS; row++) begin
        window[row][col] = '0;
        for (int pair = 0; pair < PAIRS; pair++) begin
          for (int half = 0; half < 2; half++) begin
            if (source == 2 * pair + half) begin
              window[row][col] = columns[pair][row][half*CD_P2_PIX_W+:CD_P2_PIX_W];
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
      out_sof    <= a_first_row && a_left0;
      out_eol    <= a_right0;
      out_lane   <= lane;
      out_window <= window;
    end
  end

endmodule
