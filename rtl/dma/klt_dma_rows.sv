// DMA answered rows and kept CRCs

module klt_dma_rows
  import klt_pkg::*;
  import klt_dma_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst,
    input  format_e [DMA_SLOTS-1:0]               format,
    input  logic    [DMA_SLOTS-1:0][ WIDTH_W-1:0] width,
    input  logic    [DMA_SLOTS-1:0]               slot_open,
    input  logic                                  entry_broken,
    input  logic                                  response,
    input  logic                                  response_error,
    input  logic    [ SOURCE_W-1:0]               response_source,
    input  logic                                  response_slot,
    input  logic    [          3:0]               response_len,
    input  logic    [DMA_SLOTS-1:0][        31:0] slot_crc_y,
    input  logic    [DMA_SLOTS-1:0][        31:0] slot_crc_uv,
    output logic    [   PLANES-1:0][HEIGHT_W-1:0] rows_ok,
    output logic    [         31:0]               crc_y,
    output logic    [         31:0]               crc_uv
);

  // Register the plane responses, so the counters start at flops
  logic                   answer;
  logic                   answer_error;
  logic                   answer_plane;
  logic                   answer_slot;
  logic [ROW_WORDS_W-1:0] answer_words;

  always_ff @(posedge clk) begin
    if (rst) begin
      answer <= 1'b0;
    end else begin
      answer <= response && ((response_source == SOURCE_W'(SOURCE_Y))
          || (response_source == SOURCE_W'(SOURCE_UV)));
    end
  end

  always_ff @(posedge clk) begin
    answer_error <= response_error;
    answer_plane <= (response_source == SOURCE_W'(SOURCE_UV));
    answer_slot  <= response_slot;
    answer_words <= ROW_WORDS_W'(response_len) + 1'b1;
  end

  // Words in a row of each held frame
  logic [DMA_SLOTS-1:0][ROW_WORDS_W-1:0] row_words;

  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      row_words[slot] = row_words_of(format[slot], width[slot]);
    end
  end

  // Count the rows from the top whose bursts were all answered OKAY. Bursts
  // end at row ends and each plane is answered in address order, so a row
  // is complete when its words are.
  logic [DMA_SLOTS-1:0][PLANES-1:0][   HEIGHT_W-1:0] rows;
  logic [DMA_SLOTS-1:0][PLANES-1:0][ROW_WORDS_W-1:0] words;
  logic [DMA_SLOTS-1:0][PLANES-1:0][ROW_WORDS_W-1:0] filled;
  logic [DMA_SLOTS-1:0][PLANES-1:0]                  stopped;
  logic [DMA_SLOTS-1:0][PLANES-1:0]                  hit;

  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        filled[slot][plane] = words[slot][plane] + answer_words;
        hit[slot][plane] = answer && (answer_slot == 1'(slot)) && (answer_plane == 1'(plane))
            && !stopped[slot][plane];
      end
    end
  end

  // Stop every count at a failed queue entry, because the ledger length of a
  // later response may be the damaged one. The recovery that follows ends
  // any frame that waits on these rows.
  always_ff @(posedge clk) begin
    if (rst) begin
      rows    <= '0;
      words   <= '0;
      stopped <= '0;
    end else begin
      for (int slot = 0; slot < DMA_SLOTS; slot++) begin
        for (int plane = 0; plane < PLANES; plane++) begin
          if (slot_open[slot]) begin
            rows[slot][plane]    <= '0;
            words[slot][plane]   <= '0;
            stopped[slot][plane] <= 1'b0;
          end else begin
            if (hit[slot][plane] && answer_error) begin
              stopped[slot][plane] <= 1'b1;
            end else if (hit[slot][plane] && (filled[slot][plane] == row_words[slot])) begin
              rows[slot][plane]  <= rows[slot][plane] + 1'b1;
              words[slot][plane] <= '0;
            end else if (hit[slot][plane]) begin
              words[slot][plane] <= filled[slot][plane];
            end
            if (entry_broken) begin
              stopped[slot][plane] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Show the frame of the descriptor before the newest one. The switch is
  // made in the cycle of the take, which is also the cycle of link.start.
  logic ref_held;
  logic ref_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_held <= 1'b1;
    end else if (slot_open != '0) begin
      ref_held <= slot_open[0];
    end
  end

  assign ref_slot = (slot_open != '0) ? slot_open[0] : ref_held;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      rows_ok[plane] = rows[ref_slot][plane];
    end
    crc_y  = slot_crc_y[ref_slot];
    crc_uv = slot_crc_uv[ref_slot];
  end

endmodule
