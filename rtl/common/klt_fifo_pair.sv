// Synchronous FIFO on a single-port RAM, two entries per word

module klt_fifo_pair #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter bit          ECC   = 1'b1
) (
    input  logic                                              clk,
    input  logic                                              rst,
    input  logic                                              clear,
    input  logic                                              push,
    input  logic [                                 WIDTH-1:0] wdata,
    input  logic [WIDTH+(ECC ? klt_pkg::RAM_CHECK_W : 0)-1:0] inject,
    output logic                                              full,
    input  logic                                              pop,
    output logic [                                 WIDTH-1:0] rdata,
    output logic                                              empty,
    output logic [                       $clog2(DEPTH+1)-1:0] count,
    output logic                                              corrected,
    output logic                                              uncorrectable
);

  localparam int unsigned CHECK_W = ECC ? klt_pkg::RAM_CHECK_W : 0;
  localparam int unsigned CODE_W = WIDTH + CHECK_W;
  localparam int unsigned PAIRS = DEPTH / 2;
  localparam int unsigned PAIR_ADDR_W = $clog2(PAIRS);
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIRS + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PAIR_ADDR_W-1:0] LAST_PAIR = PAIR_ADDR_W'(PAIRS - 1);

  // Head queue of decoded entries. Six places let a pair read in every
  // second cycle keep up with one pop per cycle.
  localparam int unsigned HEAD_DEPTH = 6;
  localparam int unsigned HEAD_PTR_W = 3;
  localparam int unsigned HEAD_COUNT_W = 3;
  localparam logic [HEAD_PTR_W-1:0] HEAD_LAST = HEAD_PTR_W'(HEAD_DEPTH - 1);
  localparam logic [HEAD_COUNT_W-1:0] HEAD_ROOM2 = HEAD_COUNT_W'(HEAD_DEPTH - 2);

  if (DEPTH % 2 != 0 || DEPTH < 4) begin : g_bad_depth
    $error("klt_fifo_pair: depth %0d must be even and at least 4", DEPTH);
  end

  typedef enum logic {
    WRITE_SLOT,
    READ_SLOT
  } slot_e;

  // Control state
  slot_e slot;
  logic assembly_valid;
  logic pending_valid;
  logic read_flight;
  logic [PAIR_ADDR_W-1:0] write_addr;
  logic [PAIR_ADDR_W-1:0] read_addr;
  logic [PAIR_COUNT_W-1:0] ram_pairs;
  logic [HEAD_PTR_W-1:0] head_read;
  logic [HEAD_PTR_W-1:0] head_write;
  logic [HEAD_COUNT_W-1:0] head_count;

  // Data registers
  logic [CODE_W-1:0] assembly_code;
  logic [1:0][CODE_W-1:0] pending_code;
  logic [WIDTH-1:0] head_data[HEAD_DEPTH];
  logic [HEAD_DEPTH-1:0] head_fixed;
  logic [HEAD_DEPTH-1:0] head_broken;

  // Cycle decisions
  logic push_ok;
  logic pop_ok;
  logic [CODE_W-1:0] push_code;
  logic head_room;
  logic direct;
  logic take_direct;
  logic bypass;
  logic write_issue;
  logic read_issue;
  logic pair_done;
  logic [1:0] head_in_count;
  logic [1:0][CODE_W-1:0] head_in_code;
  logic [1:0][WIDTH-1:0] head_in_data;
  logic [1:0] head_in_fixed;
  logic [1:0] head_in_broken;
  logic [2*CODE_W-1:0] ram_rdata;
  logic [HEAD_PTR_W-1:0] head_write_next;
  logic [HEAD_PTR_W-1:0] head_read_next;
  logic [HEAD_COUNT_W-1:0] head_kept;
  logic new_head;
  logic new_fixed;
  logic new_broken;

  assign push_ok = push && !full;
  assign pop_ok = pop && !empty;
  assign full = (count == COUNT_W'(DEPTH));
  assign empty = (head_count == '0);

  // Encode the pushed entry
  if (ECC) begin : g_enc
    logic [CODE_W-1:0] encoded;

    klt_secded_enc #(
        .DATA_W (WIDTH),
        .CHECK_W(CHECK_W)
    ) u_enc (
        .data(wdata),
        .code(encoded)
    );

    assign push_code = encoded ^ inject;
  end else begin : g_plain_enc
    assign push_code = wdata ^ inject;
  end

  // Choose the one source that feeds the head queue this cycle. Entries skip
  // the RAM only while nothing older waits in it, in a read or in the pending
  // pair, so order holds.
  assign head_room = (head_count <= HEAD_ROOM2);
  assign direct = (ram_pairs == '0) && !read_flight && !pending_valid;
  assign take_direct = direct && head_room;
  assign bypass = pending_valid && (ram_pairs == '0) && !read_flight && head_room;
  assign write_issue = (slot == WRITE_SLOT) && pending_valid && !bypass;
  assign read_issue = (slot == READ_SLOT) && (ram_pairs != '0) && head_room && !clear;
  assign pair_done = push_ok && assembly_valid && !take_direct;

  always_comb begin
    head_in_count = '0;
    head_in_code  = ram_rdata;
    if (read_flight) begin
      head_in_count = 2'd2;
    end else if (bypass) begin
      head_in_count = 2'd2;
      head_in_code  = pending_code;
    end else if (take_direct) begin
      if (assembly_valid) begin
        head_in_count   = 2'd1 + 2'(push_ok);
        head_in_code[0] = assembly_code;
        head_in_code[1] = push_code;
      end else begin
        head_in_count   = 2'(push_ok);
        head_in_code[0] = push_code;
      end
    end
  end

  klt_ram_sp #(
      .DEPTH(PAIRS),
      .WIDTH(2 * CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (write_issue || read_issue),
      .we   (write_issue),
      .addr (write_issue ? write_addr : read_addr),
      .wdata(pending_code),
      .rdata(ram_rdata)
  );

  // Decode both head inputs
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    if (ECC) begin : g_dec
      klt_secded_dec #(
          .DATA_W (WIDTH),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .code         (head_in_code[lane]),
          .data         (head_in_data[lane]),
          .corrected    (head_in_fixed[lane]),
          .uncorrectable(head_in_broken[lane])
      );
    end else begin : g_plain_dec
      assign head_in_data[lane]   = head_in_code[lane];
      assign head_in_fixed[lane]  = 1'b0;
      assign head_in_broken[lane] = 1'b0;
    end
  end

  // Step the head pointers with wrap
  function automatic logic [HEAD_PTR_W-1:0] head_step(logic [HEAD_PTR_W-1:0] ptr);
    return (ptr == HEAD_LAST) ? '0 : ptr + 1'b1;
  endfunction

  assign head_write_next = head_step(head_write);
  assign head_read_next  = head_step(head_read);

  // Track the slot, the tail registers and the RAM pointers
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      slot           <= WRITE_SLOT;
      assembly_valid <= 1'b0;
      pending_valid  <= 1'b0;
      read_flight    <= 1'b0;
      write_addr     <= '0;
      read_addr      <= '0;
      ram_pairs      <= '0;
      count          <= '0;
    end else begin
      slot <= (slot == WRITE_SLOT) ? READ_SLOT : WRITE_SLOT;
      if (take_direct) begin
        assembly_valid <= 1'b0;
      end else if (push_ok) begin
        assembly_valid <= !assembly_valid;
      end
      pending_valid <= pair_done || (pending_valid && !write_issue && !bypass);
      read_flight   <= read_issue;
      if (write_issue) write_addr <= (write_addr == LAST_PAIR) ? '0 : write_addr + 1'b1;
      if (read_issue) read_addr <= (read_addr == LAST_PAIR) ? '0 : read_addr + 1'b1;
      ram_pairs <= ram_pairs + PAIR_COUNT_W'(write_issue) - PAIR_COUNT_W'(read_issue);
      count <= count + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (push_ok && !assembly_valid) begin
      assembly_code <= push_code;
    end
    if (pair_done) begin
      pending_code <= {push_code, assembly_code};
    end
  end

  // Fill and drain the head queue
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      head_read  <= '0;
      head_write <= '0;
      head_count <= '0;
    end else begin
      if (pop_ok) head_read <= head_read_next;
      if (head_in_count == 2'd1) begin
        head_write <= head_write_next;
      end else if (head_in_count == 2'd2) begin
        head_write <= head_step(head_write_next);
      end
      head_count <= head_count + HEAD_COUNT_W'(head_in_count) - HEAD_COUNT_W'(pop_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (head_in_count != '0) begin
      head_data[head_write]   <= head_in_data[0];
      head_fixed[head_write]  <= head_in_fixed[0];
      head_broken[head_write] <= head_in_broken[0];
    end
    if (head_in_count == 2'd2) begin
      head_data[head_write_next]   <= head_in_data[1];
      head_fixed[head_write_next]  <= head_in_fixed[1];
      head_broken[head_write_next] <= head_in_broken[1];
    end
  end

  // Select by compare so no pointer value reads past the six places
  always_comb begin
    rdata = head_data[0];
    for (int place = 1; place < HEAD_DEPTH; place++) begin
      if (head_read == HEAD_PTR_W'(place)) rdata = head_data[place];
    end
  end

  // Report an entry's code check when it becomes the head
  assign head_kept = head_count - HEAD_COUNT_W'(pop_ok);
  assign new_head  = (pop_ok || head_count == '0) && (head_kept != '0 || head_in_count != '0);

  always_comb begin
    if (head_kept == '0) begin
      new_fixed  = head_in_fixed[0];
      new_broken = head_in_broken[0];
    end else begin
      new_fixed  = head_fixed[0];
      new_broken = head_broken[0];
      for (int place = 1; place < HEAD_DEPTH; place++) begin
        if (head_read_next == HEAD_PTR_W'(place)) begin
          new_fixed  = head_fixed[place];
          new_broken = head_broken[place];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      corrected     <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      corrected     <= new_head && !clear && new_fixed;
      uncorrectable <= new_head && !clear && new_broken;
    end
  end

endmodule
