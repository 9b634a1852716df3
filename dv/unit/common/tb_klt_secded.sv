// SECDED testbench

module tb_klt_secded;

  localparam int unsigned CASES = 15;
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];
  logic start;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Start every width together after two cycles
  initial begin
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;
  end

  tb_secded_case #(
      .DATA_W (32),
      .CHECK_W(7)
  ) u_reg (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  for (genvar index = 1; index < CASES; index++) begin : g_ram
    localparam int unsigned WIDTHS[CASES] = '{
        32,
        2,
        8,
        22,
        24,
        27,
        28,
        30,
        36,
        40,
        48,
        56,
        64,
        88,
        120
    };
    tb_secded_case #(
        .DATA_W (WIDTHS[index]),
        .CHECK_W(8)
    ) u_case (
        .clk   (clk),
        .start (start),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int total;
    $display("SECDED test");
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
