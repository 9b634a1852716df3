// Reset synchronizer testbench

module tb_klt_rst_sync;

  logic clk;
  logic rst_n = 1'b0;
  logic rst;
  int   errors;

  klt_rst_sync u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #10000;
    $fatal(1, "watchdog: no end after 10000 time units");
  end

  // Count enabled edges until reset is released
  task automatic check_release(int expected_edges);
    int edges;
    edges = 0;
    while (rst) begin
      @(posedge clk);
      #1;
      edges++;
      if (edges > 8) break;
    end
    if (edges != expected_edges) begin
      $error("reset released after %0d edges, expected %0d", edges, expected_edges);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    $display("reset synchronizer test");

    // A pin low from time zero has no falling edge
    #1;
    if (rst !== 1'b1) begin
      $error("rst not asserted before the first edge with rst_n low from time zero");
      errors++;
    end
    #22;
    if (rst !== 1'b1) begin
      $error("rst not asserted during rst_n");
      errors++;
    end

    // Release between edges
    rst_n = 1'b1;
    check_release(2);

    // Assert between edges with no clock edge
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b0;
    #1;
    if (rst !== 1'b1) begin
      $error("rst not asserted at once");
      errors++;
    end
    #1 rst_n = 1'b1;
    check_release(2);

    // A pulse shorter than a cycle still resets
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b0;
    #2 rst_n = 1'b1;
    if (rst !== 1'b1) begin
      $error("short pulse lost");
      errors++;
    end
    check_release(2);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
