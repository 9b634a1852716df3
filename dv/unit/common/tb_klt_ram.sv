// RAM wrapper testbench

module tb_klt_ram;

  localparam int unsigned CASES = 18;
  localparam int unsigned WATCHDOG = 100000;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected tilings come from a separate area calculation over the LEF sizes

  tb_ram_case #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_case #(
      .DEPTH(128),
      .WIDTH(32)
  ) u_sp_limit (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_case #(
      .DEPTH(241),
      .WIDTH(17),
      .ROWS(1),
      .COLUMNS(1),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_sp_above_limit (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_case #(
      .DEPTH(512),
      .WIDTH(70),
      .ROWS(2),
      .COLUMNS(3),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_elastic_pairs (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_case #(
      .DEPTH(128),
      .WIDTH(144),
      .ROWS(1),
      .COLUMNS(3),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_dma_pairs (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_case #(
      .DEPTH(124),
      .WIDTH(39),
      .ROWS(1),
      .COLUMNS(1),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_register_set (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_case #(
      .DEPTH(256),
      .WIDTH(32),
      .ROWS(1),
      .COLUMNS(1),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_gamma_bank (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_case #(
      .DEPTH(512),
      .WIDTH(32),
      .ROWS(2),
      .COLUMNS(1),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_gamma_copy (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_case #(
      .DEPTH(273),
      .WIDTH(38),
      .ROWS(5),
      .COLUMNS(2),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(21)
  ) u_shading_bank (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_ram_case #(
      .DEPTH(1920),
      .WIDTH(48),
      .ROWS(15),
      .COLUMNS(1),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_linebuf_48 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  tb_ram_case #(
      .DEPTH(1920),
      .WIDTH(36),
      .ROWS(1),
      .COLUMNS(1),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_linebuf_36 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  tb_ram_case #(
      .DEPTH(1920),
      .WIDTH(96),
      .ROWS(1),
      .COLUMNS(3),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_linebuf_96 (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11])
  );

  tb_ram_case #(
      .DEPTH(1920),
      .WIDTH(30),
      .ROWS(1),
      .COLUMNS(1),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39)
  ) u_chroma_row (
      .clk   (clk),
      .done  (done[12]),
      .errors(errors[12])
  );

  tb_ram_case #(
      .DEPTH(192),
      .WIDTH(144),
      .ROWS(1),
      .COLUMNS(5),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32)
  ) u_stats_zone (
      .clk   (clk),
      .done  (done[13]),
      .errors(errors[13])
  );

  tb_ram_case #(
      .DEPTH(128),
      .WIDTH(260),
      .ROWS(1),
      .COLUMNS(5),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64)
  ) u_fifo_wide_pairs (
      .clk   (clk),
      .done  (done[14]),
      .errors(errors[14])
  );

  tb_ram_case #(
      .DEPTH(4200),
      .WIDTH(20),
      .ROWS(66),
      .COLUMNS(1),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(21)
  ) u_sp_stack (
      .clk   (clk),
      .done  (done[15]),
      .errors(errors[15])
  );

  tb_ram_case #(
      .DEPTH(16),
      .WIDTH(8),
      .DUAL (1'b1)
  ) u_dual_flops (
      .clk   (clk),
      .done  (done[16]),
      .errors(errors[16])
  );

  tb_ram_case #(
      .DEPTH(64),
      .WIDTH(64),
      .DUAL (1'b1)
  ) u_dual_limit (
      .clk   (clk),
      .done  (done[17]),
      .errors(errors[17])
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
