// Synchronous FIFO

module klt_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32,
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

  localparam int unsigned FLOP_LIMIT = 4096;

  // Keep small FIFOs in flops and put larger ones into single-port RAM
  if (DEPTH * (WIDTH + (ECC ? klt_pkg::RAM_CHECK_W : 0)) > FLOP_LIMIT) begin : g_pair

    klt_fifo_pair #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .ECC  (ECC)
    ) u_pair (
        .clk          (clk),
        .rst          (rst),
        .clear        (clear),
        .push         (push),
        .wdata        (wdata),
        .inject       (inject),
        .full         (full),
        .pop          (pop),
        .rdata        (rdata),
        .empty        (empty),
        .count        (count),
        .corrected    (corrected),
        .uncorrectable(uncorrectable)
    );

  end else begin : g_flops

    localparam int unsigned CHECK_W = ECC ? klt_pkg::RAM_CHECK_W : 0;
    localparam int unsigned CODE_W = WIDTH + CHECK_W;
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
    localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

    logic [ADDR_W-1:0] write_ptr;
    logic [ADDR_W-1:0] read_ptr;
    logic [COUNT_W-1:0] ram_count;
    logic read_valid;
    logic head_valid;
    logic push_ok;
    logic pop_ok;
    logic head_load;
    logic read_issue;
    logic [CODE_W-1:0] write_code;
    logic [CODE_W-1:0] read_code;
    logic [WIDTH-1:0] read_data;
    logic read_corrected;
    logic read_uncorrectable;

    assign push_ok = push && !full;
    assign pop_ok = pop && head_valid;
    assign head_load = read_valid && (!head_valid || pop_ok);
    assign read_issue = (ram_count != '0) && (!read_valid || head_load);

    assign full = (count == COUNT_W'(DEPTH));
    assign empty = !head_valid;

    // Encode and decode stored words
    if (ECC) begin : g_ecc
      klt_secded_enc #(
          .DATA_W (WIDTH),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data(wdata),
          .code(write_code)
      );

      klt_secded_dec #(
          .DATA_W (WIDTH),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .code         (read_code),
          .data         (read_data),
          .corrected    (read_corrected),
          .uncorrectable(read_uncorrectable)
      );
    end else begin : g_plain
      assign write_code = wdata;
      assign read_data = read_code;
      assign read_corrected = 1'b0;
      assign read_uncorrectable = 1'b0;
    end

    klt_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .we   (push_ok && !clear),
        .waddr(write_ptr),
        .wdata(write_code ^ inject),
        .re   (read_issue && !clear),
        .raddr(read_ptr),
        .rdata(read_code)
    );

    // Track pointers and occupancy
    always_ff @(posedge clk) begin
      if (rst || clear) begin
        write_ptr  <= '0;
        read_ptr   <= '0;
        ram_count  <= '0;
        count      <= '0;
        read_valid <= 1'b0;
        head_valid <= 1'b0;
      end else begin
        if (push_ok) write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
        if (read_issue) read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
        ram_count  <= ram_count + COUNT_W'(push_ok) - COUNT_W'(read_issue);
        count      <= count + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
        read_valid <= read_issue || (read_valid && !head_load);
        head_valid <= head_load || (head_valid && !pop_ok);
      end
    end

    // Load the head word
    always_ff @(posedge clk) begin
      if (head_load) begin
        rdata <= read_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        corrected     <= 1'b0;
        uncorrectable <= 1'b0;
      end else begin
        corrected     <= head_load && !clear && read_corrected;
        uncorrectable <= head_load && !clear && read_uncorrectable;
      end
    end

  end

endmodule
