// Reference read ledger, response checks and quiet wait

module klt_tnr_fetch_ledger
  import klt_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       issue,
    input  logic                       issue_plane,
    input  logic [                3:0] issue_len,
    input  logic                       issue_last,
    input  logic                       ar_taken,
    input  logic                       ar_shown,
    input  logic                       drop_all,
    input  logic [               15:0] resp_limit,
    input  logic                       beat,
    input  logic                       beat_last,
    input  logic                       beat_error,
    output logic                       push,
    output logic                       push_plane,
    output logic                       push_end,
    output logic                       bus_error,
    output logic                       timeout,
    output logic                       order_fault,
    output logic                       forget,
    output logic                       quiet,
    output logic [$clog2(DEPTH+1)-1:0] outstanding
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RUN_W = 17;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  typedef struct packed {
    logic       plane;
    logic [3:0] len;
    logic       last;
  } entry_t;

  entry_t [  DEPTH-1:0] entries;
  entry_t               head;
  logic   [  PTR_W-1:0] write_ptr;
  logic   [  PTR_W-1:0] read_ptr;
  logic   [COUNT_W-1:0] drop_count;
  logic   [COUNT_W-1:0] outstanding_next;
  logic   [        3:0] beat_index;
  logic                 waiting;
  logic   [COUNT_W-1:0] accepted;
  logic                 checked;
  logic                 expect_last;
  logic                 in_order;
  logic                 complete;
  logic                 dropped;

  // Record every burst at its grant
  always_ff @(posedge clk) begin
    if (issue) begin
      entries[write_ptr] <= '{plane: issue_plane, len: issue_len, last: issue_last};
    end
  end

  // Match the beat with the oldest burst whose address was taken, in this
  // cycle or earlier, both seen one cycle after the port. At most the newest
  // burst still waits for ARREADY, because a grant needs an empty address
  // register. A grant can meet the handshake of the burst before it, which
  // then no longer waits.
  assign head = entries[read_ptr];
  assign accepted = outstanding - COUNT_W'(waiting && !ar_taken);
  assign checked = beat && !quiet;
  assign expect_last = (beat_index == head.len);
  assign in_order = checked && (accepted != '0) && (beat_last == expect_last);
  assign order_fault = checked && !in_order;
  assign complete = in_order && expect_last;
  assign dropped = (drop_count != '0);

  assign bus_error = in_order && !dropped && beat_error;
  assign push = in_order && !dropped && !beat_error;
  assign push_plane = head.plane;
  assign push_end = head.last && expect_last;

  assign forget = order_fault || timeout;
  assign outstanding_next = outstanding + COUNT_W'(issue) - COUNT_W'(complete);

  // A drop covers every burst granted so far, this cycle's included. A fault
  // forgets the address still waiting for ARREADY as well, and the quiet wait
  // then outlasts that address.
  always_ff @(posedge clk) begin
    if (rst || forget) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      outstanding <= '0;
      drop_count  <= '0;
      beat_index  <= '0;
      waiting     <= 1'b0;
    end else begin
      if (issue) begin
        waiting <= 1'b1;
      end else if (ar_taken) begin
        waiting <= 1'b0;
      end
      if (issue) write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      if (complete) read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      outstanding <= outstanding_next;
      if (complete) begin
        beat_index <= '0;
      end else if (in_order) begin
        beat_index <= beat_index + 1'b1;
      end
      if (drop_all || bus_error) begin
        drop_count <= outstanding_next;
      end else if (complete && dropped) begin
        drop_count <= drop_count - 1'b1;
      end
    end
  end

  // Time the wait for the next beat while an address has been taken. Each
  // count keeps a flag that its next cycle reaches the limit, so the compare
  // with resp_limit stays out of the grant.
  logic [RUN_W-1:0] wait_count;
  logic [RUN_W-1:0] wait_next;
  logic             wait_due;

  assign timeout = !quiet && (accepted != '0) && !beat && wait_due;

  always_comb begin
    if (rst || quiet || beat || forget || (accepted == '0)) begin
      wait_next = '0;
    end else if (wait_count != RUN_W'(resp_limit)) begin
      wait_next = wait_count + 1'b1;
    end else begin
      wait_next = wait_count;
    end
  end

  always_ff @(posedge clk) begin
    wait_count <= wait_next;
    wait_due   <= (wait_next + 1'b1 >= RUN_W'(resp_limit));
  end

  // Wait for the bus to fall silent after reset and after a fault. The count
  // starts only once no address is presented, because a forgotten address
  // stays on AR until taken and its beats must fall inside the wait.
  logic [RUN_W-1:0] low_count;
  logic [RUN_W-1:0] low_next;
  logic             low_due;

  always_comb begin
    if (rst || !quiet || beat || ar_shown) begin
      low_next = '0;
    end else if (low_count != RUN_W'(resp_limit)) begin
      low_next = low_count + 1'b1;
    end else begin
      low_next = low_count;
    end
  end

  always_ff @(posedge clk) begin
    low_count <= low_next;
    low_due   <= (low_next + 1'b1 >= RUN_W'(resp_limit));
  end

  always_ff @(posedge clk) begin
    if (rst || forget) begin
      quiet <= 1'b1;
    end else if (quiet && !beat && !ar_shown && low_due) begin
      quiet <= 1'b0;
    end
  end

endmodule
