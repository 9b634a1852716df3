// PWL evaluator testbench

module tb_klt_pwl;

  localparam int unsigned CASES = 2;
  localparam int unsigned WATCHDOG = 200000;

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
    $display("PWL test, seed %0d", seed);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
  end

  tb_pwl_case #(
      .IN_W      (klt_pkg::RAW_W),
      .OUT_W     (klt_pkg::LIN_W),
      .SLOPE_FRAC(klt_pkg::DEC_SLOPE_FRAC)
  ) u_decompand (
      .clk   (clk),
      .rst   (rst),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_pwl_case #(
      .IN_W      (klt_pkg::LIN_W),
      .OUT_W     (klt_pkg::PIX_W),
      .SLOPE_FRAC(klt_pkg::CMP_SLOPE_FRAC)
  ) u_compress (
      .clk   (clk),
      .rst   (rst),
      .done  (done[1]),
      .errors(errors[1])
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
