// FIFO and skid buffer testbench

module tb_klt_fifo;

  localparam int unsigned CASES = 6;
  localparam int unsigned WATCHDOG = 400000;

  logic clk;
  logic rst;
  logic [CASES-1:0] done;
  int errors[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = -1;
    $display("FIFO and skid buffer test, seed %0d", seed);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
  end

  tb_fifo_case #(
      .DEPTH(16),
      .WIDTH(32),
      .ECC  (1'b1)
  ) u_small (
      .clk   (clk),
      .rst   (rst),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_case #(
      .DEPTH(5),
      .WIDTH(8),
      .ECC  (1'b0)
  ) u_odd (
      .clk   (clk),
      .rst   (rst),
      .done  (done[1]),
      .errors(errors[1])
  );

  // DMA plane half and elastic buffer sizes, on single-port RAM
  tb_fifo_case #(
      .DEPTH(256),
      .WIDTH(64),
      .ECC  (1'b1),
      .WORDS(8000)
  ) u_dma_half (
      .clk   (clk),
      .rst   (rst),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_fifo_case #(
      .DEPTH(1024),
      .WIDTH(28),
      .ECC  (1'b1),
      .WORDS(20000)
  ) u_elastic (
      .clk   (clk),
      .rst   (rst),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_fifo_case #(
      .DEPTH(256),
      .WIDTH(130),
      .ECC  (1'b0),
      .WORDS(6000)
  ) u_wide (
      .clk   (clk),
      .rst   (rst),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_skid_case #(
      .WIDTH(24)
  ) u_skid (
      .clk   (clk),
      .rst   (rst),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "watchdog: cases not done after %0d cycles (done %b)", WATCHDOG, done);
      end
    join_any
    total = 0;
    for (int index = 0; index < CASES; index++) total += errors[index];
    if (total != 0) $fatal(1, "%0d errors", total);
    $display("PASS");
    $finish;
  end

endmodule
