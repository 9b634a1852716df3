// Line-buffer testbench

module tb_klt_linebuf;

  localparam int unsigned CASES = 6;
  // The full-size case presents 136,608 words at about 1.26 cycles a word with its stalls and
  // idle cycles, so two cycles a word bounds the run.
  localparam int unsigned WATCHDOG = 300000;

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
    $display("line-buffer test, seed %0d", seed);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
  end

  tb_linebuf_case #(
      .K    (4),
      .WIDTH(40),
      .DEPTH(32)
  ) u_frontend (
      .clk   (clk),
      .rst   (rst),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_linebuf_case #(
      .K    (6),
      .WIDTH(28),
      .DEPTH(32)
  ) u_green (
      .clk   (clk),
      .rst   (rst),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_linebuf_case #(
      .K    (2),
      .WIDTH(88),
      .DEPTH(32)
  ) u_pass2 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_linebuf_case #(
      .K    (1),
      .WIDTH(24),
      .DEPTH(32)
  ) u_chroma (
      .clk   (clk),
      .rst   (rst),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_linebuf_case #(
      .K    (6),
      .WIDTH(56),
      .DEPTH(32)
  ) u_pass1 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Full-size rows map to the RAM macros
  tb_linebuf_case #(
      .K     (4),
      .WIDTH (40),
      .DEPTH (1920),
      .EN_PCT(90)
  ) u_macro (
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
