// DMA issued burst ledger

module klt_dma_ledger
  import klt_pkg::*;
#(
    parameter int unsigned SOURCE_W    = 2,
    parameter int unsigned ORDER_DEPTH = 32
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    order_push,
    input  logic                    sent,
    input  logic     [SOURCE_W-1:0] source,
    input  logic     [         3:0] len,
    input  logic                    slot,
    input  logic                    order_pop,
    input  logic                    w_take,
    output logic                    head_sent,
    output logic     [SOURCE_W-1:0] w_source,
    output logic     [         3:0] w_len,
    output logic                    w_slot,
    input  logic                    response,
    output logic     [SOURCE_W-1:0] b_source,
    output logic     [         3:0] b_len,
    output logic                    b_slot,
    output logic                    corrected,
    output logic                    uncorrectable,
    output logic                    error_slot,
    input  inj_req_t                inj,
    output logic                    inj_done
);

  localparam int unsigned DEPTH = DMA_MAX_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SEQ_W = $clog2(ORDER_DEPTH);
  localparam int unsigned ENTRY_W = SEQ_W + SOURCE_W + 4 + 1;
  localparam int unsigned CODE_W = ENTRY_W + RAM_CHECK_W;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [SEQ_W-1:0] SEQ_LAST = SEQ_W'(ORDER_DEPTH - 1);

  // The slot is codeword bit 0
  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic [SOURCE_W-1:0] source;
    logic [3:0]          len;
    logic                slot;
  } entry_t;

  logic   [ CODE_W-1:0] entries      [DEPTH];
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] w_ptr;
  logic   [  PTR_W-1:0] b_ptr;
  logic   [COUNT_W-1:0] w_pending;
  logic   [COUNT_W-1:0] b_pending;
  logic   [  SEQ_W-1:0] push_seq;
  logic   [  SEQ_W-1:0] pop_seq;

  // Encode an entry for each burst sent on AW
  entry_t               written;
  logic   [ CODE_W-1:0] written_code;
  logic   [ CODE_W-1:0] inject;
  logic   [ CODE_W-1:0] stored_code;

  assign written.seq    = push_seq;
  assign written.source = source;
  assign written.len    = len;
  assign written.slot   = slot;

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_DMA_LEDGER)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(sent),
      .mask (inject),
      .done (inj_done)
  );

  klt_secded_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_enc (
      .data(written),
      .code(written_code)
  );

  assign stored_code = written_code ^ inject;

  always_ff @(posedge clk) begin
    if (sent) begin
      entries[write_ptr] <= stored_code;
    end
  end

  // Step the pointers and the W order positions
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      w_ptr     <= '0;
      b_ptr     <= '0;
      w_pending <= '0;
      b_pending <= '0;
      push_seq  <= '0;
      pop_seq   <= '0;
    end else begin
      if (sent) write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      if (w_take) w_ptr <= (w_ptr == LAST) ? '0 : w_ptr + 1'b1;
      if (response) b_ptr <= (b_ptr == LAST) ? '0 : b_ptr + 1'b1;
      w_pending <= w_pending + COUNT_W'(sent) - COUNT_W'(w_take);
      b_pending <= b_pending + COUNT_W'(sent) - COUNT_W'(response);
      if (order_push) push_seq <= (push_seq == SEQ_LAST) ? '0 : push_seq + 1'b1;
      if (order_pop) pop_seq <= (pop_seq == SEQ_LAST) ? '0 : pop_seq + 1'b1;
    end
  end

  // Register the codewords of the oldest burst not yet started on W and of
  // the oldest not yet answered, so that each decoder starts at a flop. A
  // head that is taken or empty loads the next entry, or the one being
  // written when no other is held.
  logic [PTR_W-1:0] w_next;
  logic [PTR_W-1:0] b_next;
  logic [CODE_W-1:0] w_code;
  logic [CODE_W-1:0] b_code;
  logic w_load;
  logic b_load;

  assign w_next = (w_ptr == LAST) ? '0 : w_ptr + 1'b1;
  assign b_next = (b_ptr == LAST) ? '0 : b_ptr + 1'b1;
  assign w_load = w_take || (w_pending == '0);
  assign b_load = response || (b_pending == '0);

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_code <= (w_pending > COUNT_W'(1)) ? entries[w_next] : stored_code;
    end
    if (b_load) begin
      b_code <= (b_pending > COUNT_W'(1)) ? entries[b_next] : stored_code;
    end
  end

  // Mark a W head that holds a newly loaded entry
  logic w_fresh;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_fresh <= 1'b0;
    end else begin
      w_fresh <= w_load && ((w_pending > COUNT_W'(1)) || sent);
    end
  end

  // Decode both heads
  entry_t w_entry;
  entry_t b_entry;
  logic   w_fixed;
  logic   w_failed;
  logic   b_fixed;
  logic   b_failed;

  klt_secded_dec #(
      .DATA_W (ENTRY_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_w_dec (
      .code         (w_code),
      .data         (w_entry),
      .corrected    (w_fixed),
      .uncorrectable(w_failed)
  );

  klt_secded_dec #(
      .DATA_W (ENTRY_W),
      .CHECK_W(RAM_CHECK_W)
  ) u_b_dec (
      .code         (b_code),
      .data         (b_entry),
      .corrected    (b_fixed),
      .uncorrectable(b_failed)
  );

  assign head_sent = (w_pending != '0) && (w_entry.seq == pop_seq);
  assign w_source  = w_entry.source;
  assign w_len     = w_entry.len;
  assign w_slot    = w_entry.slot;
  assign b_source  = b_entry.source;
  assign b_len     = b_entry.len;
  assign b_slot    = b_entry.slot;

  // Report each entry once, a cycle after it reaches the W head. The
  // response side reads the entry again later and reports nothing, so a
  // flip is neither counted twice nor raised twice.
  always_ff @(posedge clk) begin
    if (rst) begin
      corrected     <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      corrected     <= w_fresh && w_fixed;
      uncorrectable <= w_fresh && w_failed;
    end
  end

  always_ff @(posedge clk) begin
    error_slot <= w_entry.slot;
  end

  logic unused_bits;
  assign unused_bits = ^{b_entry.seq, b_fixed, b_failed};

endmodule
