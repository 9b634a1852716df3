// RAM wrapper test case for one size

module tb_ram_case #(
    parameter int unsigned DEPTH       = 32,
    parameter int unsigned WIDTH       = 16,
    parameter bit          DUAL        = 1'b0,
    parameter int unsigned OPS         = 6000,
    // Expected tiling, zero rows for flops
    parameter int unsigned ROWS        = 0,
    parameter int unsigned COLUMNS     = 0,
    parameter int unsigned MACRO_DEPTH = 0,
    parameter int unsigned MACRO_WIDTH = 0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic en;
  logic we;
  logic re;
  logic [ADDR_W-1:0] addr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [DEPTH-1:0] written;
  logic [WIDTH-1:0] expected;
  logic expect_valid;
  int checked;

  if (DUAL) begin : g_dual
    klt_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .we   (we),
        .waddr(addr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_single
    klt_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Compare the chosen macro and tiling with the expected ones
    initial begin
      #1;
      if (ROWS == 0 && DEPTH * WIDTH > 4096) begin
        $error("RAM %0dx%0d: no tiling expected above the flop limit", DEPTH, WIDTH);
        errors++;
      end else if (ROWS != 0 && (u_dut.ROWS != ROWS || u_dut.COLUMNS != COLUMNS ||
                                 u_dut.MACRO_DEPTH != MACRO_DEPTH ||
                                 u_dut.MACRO_WIDTH != MACRO_WIDTH)) begin
        $error("RAM %0dx%0d: %0d x %0d macros of %0dx%0d, expected %0d x %0d of %0dx%0d", DEPTH,
               WIDTH, u_dut.ROWS, u_dut.COLUMNS, u_dut.MACRO_DEPTH, u_dut.MACRO_WIDTH, ROWS,
               COLUMNS, MACRO_DEPTH, MACRO_WIDTH);
        errors++;
      end else if (ROWS != 0) begin
        $display("RAM %0dx%0d: %0d x %0d macros of %0dx%0d", DEPTH, WIDTH, ROWS, COLUMNS,
                 MACRO_DEPTH, MACRO_WIDTH);
      end
    end
  end

  // Read data must match the last write; it holds through idle cycles
  initial
    forever begin
      @(negedge clk);
      if (expect_valid) begin
        if (rdata !== expected) begin
          $error("RAM %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
          errors++;
        end
        checked++;
      end
    end

  always @(posedge clk) begin
    if (DUAL ? re : (en && !we)) begin
      expect_valid <= written[DUAL?raddr : addr];
      expected <= model[DUAL?raddr : addr];
    end else if (!DUAL && en && we) begin
      expect_valid <= 1'b0;
    end
    if (DUAL ? we : (en && we)) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    written = '0;
    expect_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    raddr = '0;
    wdata = '0;
    repeat (2) @(negedge clk);
    for (int op = 0; op < OPS; op++) begin
      en = $urandom_range(3) != 0;
      we = (op < DEPTH / 2) || ($urandom_range(1) == 0);
      re = $urandom_range(1) == 0;
      addr = ($urandom_range(1) == 0) ? ADDR_W'(op % DEPTH) : ADDR_W'($urandom_range(DEPTH - 1));
      raddr = ADDR_W'($urandom_range(DEPTH - 1));
      if (DUAL && we && raddr == addr) re = 1'b0;
      wdata = WIDTH'({$urandom, $urandom, $urandom});
      @(negedge clk);
    end
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    @(negedge clk);
    if (checked == 0) begin
      $error("RAM %0dx%0d: nothing checked", DEPTH, WIDTH);
      errors++;
    end
    $display("RAM %0dx%0d %s: %0d reads checked", DEPTH, WIDTH, DUAL ? "1r1w" : "sp", checked);
    done = 1'b1;
  end

endmodule
