// RAM wrapper testbench

module tb_klt_ram;

  localparam int unsigned CASES = 6;
  localparam int unsigned WATCHDOG = 100000;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_ram_case #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_case #(
      .DEPTH(1920),
      .WIDTH(48)
  ) u_sp_row (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_case #(
      .DEPTH(4200),
      .WIDTH(20)
  ) u_sp_stack (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_case #(
      .DEPTH(16),
      .WIDTH(8),
      .DUAL (1'b1)
  ) u_dual_flops (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_case #(
      .DEPTH(1024),
      .WIDTH(32),
      .DUAL (1'b1)
  ) u_dual_elastic (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_case #(
      .DEPTH(300),
      .WIDTH(70),
      .DUAL (1'b1)
  ) u_dual_wide (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    int total;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = -1;
    $display("RAM wrapper test, seed %0d", seed);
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
