// DMA plane packer, FIFO and burst builder

module klt_dma_plane
  import klt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = DMA_FIFO_DEPTH,
    parameter int unsigned BURST_DEPTH  = DMA_BURST_DEPTH,
    parameter inj_target_e TARGET       = INJ_DMA_Y_FIFO,
    parameter inj_target_e QUEUE_TARGET = INJ_DMA_Y_BURST
) (
    input  logic                                      clk,
    input  logic                                      rst,
           klt_pix_if.snk                             in,
    input  logic                                      purge,
    input  logic                                      active,
    input  logic                                      slot,
    input  format_e                                   format,
    input  logic          [      AXI_ADDR_W-1:0]      base,
    input  logic          [                15:0]      stride,
    input  logic          [        HEIGHT_W-1:0]      rows,
    input  logic          [         WIDTH_W-1:0]      width,
    input  logic                                      abort_input,
    output logic                                      frame_done,
    output logic          [                31:0]      crc,
    output logic                                      data_push,
    input  logic                                      data_pop,
    output logic          [      AXI_DATA_W-1:0]      data_rdata,
    output logic                                      data_empty,
    output logic          [DMA_FIFO_COUNT_W-1:0]      data_count,
    input  logic                                      burst_pop,
    output logic                                      burst_valid,
    output logic          [ DMA_WORD_ADDR_W-1:0]      burst_addr,
    output logic          [                 3:0]      burst_len,
    output logic                                      burst_slot,
    output logic                                      burst_leave,
    output logic                                      burst_push,
    output logic                                      burst_push_slot,
    output logic          [                 2:0]      corrected,
    output logic                                      uncorrectable,
    output logic          [       DMA_SLOTS-1:0][2:0] slot_fixed,
    output logic          [       DMA_SLOTS-1:0]      slot_broken,
    output logic                                      entry_broken,
    input  inj_req_t                                  inj,
    output logic                                      inj_done
);

  localparam int unsigned HALF_W = AXI_DATA_W / 2;
  localparam int unsigned HALF_CODE_W = HALF_W + RAM_CHECK_W;
  localparam int unsigned BURST_W = DMA_WORD_ADDR_W + 4 + 1;
  localparam int unsigned BURST_CODE_W = BURST_W + RAM_CHECK_W;
  localparam int unsigned PAGE_WORDS_W = 8;
  localparam int unsigned BEAT_COUNT_W = 3;
  localparam int unsigned ROW_WORDS_W = WIDTH_W - 3;

  // Input buffer
  logic                  skid_valid;
  logic                  skid_ready;
  logic                  skid_sof;
  logic [1:0][YUV_W-1:0] skid_sample;

  klt_dma_intake #(
      .WIDTH(2 * YUV_W)
  ) u_intake (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in.valid),
      .in_ready (in.ready),
      .in_sof   (in.sof),
      .in_data  (in.data),
      .purge    (purge),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_sof  (skid_sof),
      .out_data (skid_sample)
  );

  logic unused_eol;
  assign unused_eol = in.eol;

  // Frame state
  logic                       dropping;
  logic                       aborting;
  logic                       fresh;
  logic [   BEAT_COUNT_W-1:0] beat_count;
  logic [     AXI_DATA_W-1:0] pack;
  logic [    ROW_WORDS_W-1:0] word_in_row;
  logic [       HEIGHT_W-1:0] row_count;
  logic [DMA_WORD_ADDR_W-1:0] row_base;
  logic [DMA_WORD_ADDR_W-1:0] word_addr;
  logic [DMA_WORD_ADDR_W-1:0] burst_start;
  logic [                4:0] burst_count;
  logic                       data_full;
  logic                       burst_full;
  logic                       take_drop;
  logic                       take_live;

  assign take_drop = skid_valid && dropping && !skid_sof;
  assign take_live = skid_valid && active && !aborting && !abort_input && !(dropping && !skid_sof)
      && !data_full && !burst_full;
  assign skid_ready = take_drop || take_live;

  // Convert samples to bytes
  logic [31:0] chunk;
  logic [BEAT_COUNT_W-1:0] last_beat;

  function automatic logic [7:0] to_byte(logic [YUV_W-1:0] sample);
    return (sample >= YUV_W'(1022)) ? 8'hFF : 8'((sample + YUV_W'(2)) >> 2);
  endfunction

  always_comb begin
    if (format == FMT_P010) begin
      chunk = {skid_sample[1], 6'b0, skid_sample[0], 6'b0};
      last_beat = BEAT_COUNT_W'(3);
    end else begin
      chunk = {16'b0, to_byte(skid_sample[1]), to_byte(skid_sample[0])};
      last_beat = BEAT_COUNT_W'(7);
    end
  end

  // Place the chunk in the word
  logic [AXI_DATA_W-1:0] word;
  logic                  word_done;

  // Place with constant selects, because an indexed select leaves undefined
  // bits, which the formal flow rejects once the check bits reach the counts
  always_comb begin
    word = pack;
    for (int beat = 0; beat < 8; beat++) begin
      if (format == FMT_P010) begin
        if ((beat < 4) && (beat_count[1:0] == 2'(beat))) begin
          word[32*beat+:32] = chunk;
        end
      end else if (beat_count == BEAT_COUNT_W'(beat)) begin
        word[16*beat+:16] = chunk[15:0];
      end
    end
  end

  assign word_done = take_live && (beat_count == last_beat);
  assign data_push = word_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_count <= '0;
    end else if (abort_input) begin
      beat_count <= '0;
    end else if (take_live) begin
      beat_count <= word_done ? '0 : beat_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_live) begin
      pack <= word;
    end
  end

  // Flip injected bits into the low half
  logic [HALF_CODE_W-1:0] inject;
  logic                   data_inj_done;

  klt_inj_mask #(
      .CODE_W(HALF_CODE_W),
      .TARGET(TARGET)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(word_done),
      .mask (inject),
      .done (data_inj_done)
  );

  // Data FIFO in two checked halves
  logic [1:0] half_full;
  logic [1:0] half_empty;
  logic [1:0] half_fixed;
  logic [1:0] half_broken;
  logic [1:0][$clog2(FIFO_DEPTH+1)-1:0] half_count;

  for (genvar half = 0; half < 2; half++) begin : g_half
    klt_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(HALF_W),
        .ECC  (1'b1)
    ) u_data (
        .clk          (clk),
        .rst          (rst),
        .clear        (1'b0),
        .push         (word_done),
        .wdata        (word[HALF_W*half+:HALF_W]),
        .inject       ((half == 0) ? inject : '0),
        .full         (half_full[half]),
        .pop          (data_pop),
        .rdata        (data_rdata[HALF_W*half+:HALF_W]),
        .empty        (half_empty[half]),
        .count        (half_count[half]),
        .corrected    (half_fixed[half]),
        .uncorrectable(half_broken[half])
    );
  end

  assign data_full  = |half_full;
  assign data_empty = |half_empty;
  assign data_count = DMA_FIFO_COUNT_W'(half_count[0]);

  // Track the frame of the head word. Words leave in frame order, so the
  // head belongs to the slot that still holds words, the older one first.
  localparam int unsigned WORDS_W = $clog2(FIFO_DEPTH + 1);

  logic [DMA_SLOTS-1:0][WORDS_W-1:0] slot_words;
  logic                              older_slot;
  logic                              head_slot;

  logic                              older_empty;

  assign older_empty = older_slot ? (slot_words[1] == '0) : (slot_words[0] == '0);
  assign head_slot   = older_empty ? !older_slot : older_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_words <= '0;
      older_slot <= 1'b0;
    end else begin
      for (int index = 0; index < DMA_SLOTS; index++) begin
        if (word_done && (slot == 1'(index)) && !(data_pop && (head_slot == 1'(index)))) begin
          slot_words[index] <= slot_words[index] + 1'b1;
        end else if (!(word_done && (slot == 1'(index))) && data_pop
            && (head_slot == 1'(index))) begin
          slot_words[index] <= slot_words[index] - 1'b1;
        end
      end
      older_slot <= head_slot;
    end
  end

  // Address of the word being pushed
  logic [DMA_WORD_ADDR_W-1:0] base_word;
  logic [DMA_WORD_ADDR_W-1:0] addr_now;
  logic [DMA_WORD_ADDR_W-1:0] row_now;
  logic [DMA_WORD_ADDR_W-1:0] next_addr;
  logic [DMA_WORD_ADDR_W-1:0] next_row;
  logic [DMA_WORD_ADDR_W-1:0] start_now;
  logic [                4:0] count_now;
  logic [    ROW_WORDS_W-1:0] row_words;
  logic                       row_end;
  logic                       frame_end;
  logic                       close;

  assign base_word = base[AXI_ADDR_W-1:4];
  assign addr_now = fresh ? base_word : word_addr;
  assign row_now = fresh ? base_word : row_base;
  assign next_addr = addr_now + 1'b1;
  assign next_row = row_now + DMA_WORD_ADDR_W'(stride[15:4]);
  assign row_words = klt_dma_pkg::row_words_of(format, width);
  assign start_now = (burst_count == '0) ? addr_now : burst_start;
  assign count_now = burst_count + 1'b1;
  assign row_end = (word_in_row == row_words - 1'b1);
  assign frame_end = row_end && (row_count == rows - 1'b1);
  assign close = (count_now == 5'(DMA_MAX_BEATS)) || (next_addr[PAGE_WORDS_W-1:0] == '0) || row_end;

  // Close the open burst of an aborted frame
  logic abort_close;
  logic abort_end;

  assign abort_close = aborting && (burst_count != '0) && !burst_full;
  assign abort_end   = aborting && ((burst_count == '0) || !burst_full);

  // Burst queue
  logic [              BURST_W-1:0] burst_wdata;
  logic [              BURST_W-1:0] burst_rdata;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_queued;
  logic                             burst_empty;
  logic                             burst_fixed;
  logic                             burst_broken;

  always_comb begin
    burst_push  = 1'b0;
    burst_wdata = {start_now, 4'(count_now - 1'b1), slot};
    if (abort_close) begin
      burst_push  = 1'b1;
      burst_wdata = {burst_start, 4'(burst_count - 1'b1), slot};
    end else if (word_done && close) begin
      burst_push = 1'b1;
    end
  end

  assign burst_push_slot = slot;

  logic [BURST_CODE_W-1:0] burst_inject;
  logic                    burst_inj_done;

  klt_inj_mask #(
      .CODE_W(BURST_CODE_W),
      .TARGET(QUEUE_TARGET)
  ) u_burst_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(burst_push),
      .mask (burst_inject),
      .done (burst_inj_done)
  );

  assign inj_done = data_inj_done || burst_inj_done;

  klt_fifo #(
      .DEPTH(BURST_DEPTH),
      .WIDTH(BURST_W),
      .ECC  (1'b1)
  ) u_burst (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .push         (burst_push),
      .wdata        (burst_wdata),
      .inject       (burst_inject),
      .full         (burst_full),
      .pop          (burst_leave),
      .rdata        (burst_rdata),
      .empty        (burst_empty),
      .count        (burst_queued),
      .corrected    (burst_fixed),
      .uncorrectable(burst_broken)
  );

  // Pass over a failed head entry at once and without a grant, because none
  // of its fields can be trusted
  logic burst_skip;
  logic unused_entry_slot;

  assign burst_skip = burst_broken && !burst_empty;
  assign burst_valid = !burst_empty && !burst_skip;
  assign burst_leave = burst_pop || burst_skip;
  assign {burst_addr, burst_len, unused_entry_slot} = burst_rdata;
  assign entry_broken = burst_broken;

  // Count the queued bursts of each slot. Bursts leave in frame order, so
  // the head belongs to the older slot that still has bursts, whatever its
  // entry says. The head slot is kept in a flop, because it selects the
  // aborted flag that the arbiter reads.
  localparam int unsigned BURSTS_W = $clog2(BURST_DEPTH + 1);

  logic [DMA_SLOTS-1:0][BURSTS_W-1:0] slot_bursts;
  logic [DMA_SLOTS-1:0][BURSTS_W-1:0] bursts_next;

  always_comb begin
    for (int index = 0; index < DMA_SLOTS; index++) begin
      bursts_next[index] = slot_bursts[index] + BURSTS_W'(burst_push && (slot == 1'(index)))
          - BURSTS_W'(burst_leave && (burst_slot == 1'(index)));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_bursts <= '0;
      burst_slot  <= 1'b0;
    end else begin
      slot_bursts <= bursts_next;
      if ((bursts_next[burst_slot] == '0) && (bursts_next[!burst_slot] != '0)) begin
        burst_slot <= !burst_slot;
      end
    end
  end

  // Walk rows and bursts
  logic end_pulse;

  assign end_pulse = (word_done && frame_end) || abort_end;

  always_ff @(posedge clk) begin
    if (rst) begin
      dropping    <= 1'b0;
      aborting    <= 1'b0;
      fresh       <= 1'b1;
      word_in_row <= '0;
      row_count   <= '0;
      burst_count <= '0;
    end else begin
      if (take_live && skid_sof) begin
        dropping <= 1'b0;
      end
      if (abort_input) begin
        dropping <= 1'b1;
        aborting <= 1'b1;
      end else if (abort_end) begin
        aborting    <= 1'b0;
        fresh       <= 1'b1;
        word_in_row <= '0;
        row_count   <= '0;
        burst_count <= '0;
      end else if (word_done) begin
        fresh <= frame_end;
        burst_count <= close ? '0 : count_now;
        if (row_end) begin
          word_in_row <= '0;
          row_count   <= frame_end ? '0 : row_count + 1'b1;
        end else begin
          word_in_row <= word_in_row + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_done) begin
      burst_start <= start_now;
      word_addr   <= row_end ? next_row : next_addr;
      row_base    <= row_end ? next_row : row_now;
    end
  end

  // CRC of the pushed words, ready two cycles after the last one
  logic [ 1:0] end_delay;
  logic        has_words;
  logic [31:0] crc_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      end_delay <= '0;
      has_words <= 1'b0;
    end else begin
      end_delay <= {end_delay[0], end_pulse};
      if (word_done) begin
        has_words <= 1'b1;
      end else if (end_delay[1]) begin
        has_words <= 1'b0;
      end
    end
  end

  klt_crc32 u_crc (
      .clk  (clk),
      .rst  (rst),
      .valid(word_done),
      .start(fresh),
      .data (word),
      .bytes(5'(AXI_DATA_W / 8)),
      .crc  (crc_value)
  );

  assign crc = has_words ? crc_value : '0;
  assign frame_done = end_delay[1];

  logic unused_bits;
  assign unused_bits = ^{base[3:0], stride[3:0], half_count[1], burst_queued};

  // Report errors, and the frame each one belongs to
  assign corrected = 3'(half_fixed[0]) + 3'(half_fixed[1]) + 3'(burst_fixed);
  assign uncorrectable = |half_broken || burst_broken;

  always_comb begin
    for (int index = 0; index < DMA_SLOTS; index++) begin
      slot_fixed[index]  = '0;
      slot_broken[index] = 1'b0;
      if (head_slot == 1'(index)) begin
        slot_fixed[index]  = 3'(half_fixed[0]) + 3'(half_fixed[1]);
        slot_broken[index] = |half_broken;
      end
      if (burst_slot == 1'(index)) begin
        slot_fixed[index] = slot_fixed[index] + 3'(burst_fixed);
      end
    end
  end

endmodule
