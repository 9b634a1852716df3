// DMA issued burst ledger

module klt_dma_ledger
  import klt_pkg::*;
#(
    parameter int unsigned SOURCE_W    = 2,
    parameter int unsigned ORDER_DEPTH = 32
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                order_push,
    input  logic                sent,
    input  logic [SOURCE_W-1:0] source,
    input  logic [         3:0] len,
    input  logic                slot,
    input  logic                order_pop,
    input  logic                w_take,
    output logic                head_sent,
    output logic [SOURCE_W-1:0] w_source,
    output logic [         3:0] w_len,
    output logic                w_slot,
    input  logic                response,
    output logic [SOURCE_W-1:0] b_source,
    output logic                b_slot,
    output logic                broken
);

  localparam int unsigned DEPTH = DMA_MAX_OUTSTANDING;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SEQ_W = $clog2(ORDER_DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [SEQ_W-1:0] SEQ_LAST = SEQ_W'(ORDER_DEPTH - 1);

  typedef struct packed {
    logic                parity;
    logic [SEQ_W-1:0]    seq;
    logic [SOURCE_W-1:0] source;
    logic [3:0]          len;
    logic                slot;
  } entry_t;

  entry_t               entries   [DEPTH];
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] w_ptr;
  logic   [  PTR_W-1:0] b_ptr;
  logic   [COUNT_W-1:0] w_pending;
  logic   [  SEQ_W-1:0] push_seq;
  logic   [  SEQ_W-1:0] pop_seq;

  // Write an entry for each burst sent on AW
  entry_t               written;

  always_comb begin
    written.seq    = push_seq;
    written.source = source;
    written.len    = len;
    written.slot   = slot;
    written.parity = ^{push_seq, source, len, slot};
  end

  always_ff @(posedge clk) begin
    if (sent) begin
      entries[write_ptr] <= written;
    end
  end

  // Step the pointers and the W order positions
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      w_ptr     <= '0;
      b_ptr     <= '0;
      w_pending <= '0;
      push_seq  <= '0;
      pop_seq   <= '0;
    end else begin
      if (sent) write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      if (w_take) w_ptr <= (w_ptr == LAST) ? '0 : w_ptr + 1'b1;
      if (response) b_ptr <= (b_ptr == LAST) ? '0 : b_ptr + 1'b1;
      w_pending <= w_pending + COUNT_W'(sent) - COUNT_W'(w_take);
      if (order_push) push_seq <= (push_seq == SEQ_LAST) ? '0 : push_seq + 1'b1;
      if (order_pop) pop_seq <= (pop_seq == SEQ_LAST) ? '0 : pop_seq + 1'b1;
    end
  end

  // Read the oldest burst not yet started on W and the oldest not yet answered
  entry_t w_entry;
  entry_t b_entry;

  assign w_entry   = entries[w_ptr];
  assign b_entry   = entries[b_ptr];
  assign head_sent = (w_pending != '0) && (w_entry.seq == pop_seq);
  assign w_source  = w_entry.source;
  assign w_len     = w_entry.len;
  assign w_slot    = w_entry.slot;
  assign b_source  = b_entry.source;
  assign b_slot    = b_entry.slot;

  // Check parity on every read; report a cycle later to keep the bus inputs off the fault outputs
  always_ff @(posedge clk) begin
    if (rst) begin
      broken <= 1'b0;
    end else begin
      broken <= (w_take && (^w_entry)) || (response && (^b_entry));
    end
  end

endmodule
