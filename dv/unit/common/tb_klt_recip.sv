// Reciprocal testbench against exact 1/x

module tb_klt_recip;

  localparam int unsigned IN_W = 24;
  localparam int unsigned EXP_W = $clog2(IN_W);
  localparam int unsigned LATENCY = 3;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned RANDOM_INPUTS = 50000;
  localparam real BOUND = 0.00145;

  logic clk;
  logic en;
  logic [IN_W-1:0] x;
  logic [9:0] mantissa;
  logic [EXP_W-1:0] exponent;
  logic [LATENCY-1:0][IN_W-1:0] pipe;
  int filled;
  int checked;
  int errors;
  real worst;
  logic fresh;

  klt_recip #(
      .IN_W(IN_W)
  ) u_dut (
      .clk     (clk),
      .en      (en),
      .x       (x),
      .mantissa(mantissa),
      .exponent(exponent)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // Relative error of the result against 1/x, with zero read as one
  function automatic real relative_error(logic [IN_W-1:0] value, logic [9:0] result_mantissa,
                                         logic [EXP_W-1:0] result_exponent);
    real approximation;
    real exact;
    exact = (value == 0) ? 1.0 : real'(value);
    // Scale by a shift rather than a real power, which Verilator's code generation rejects
    approximation = real'(result_mantissa) / real'(64'd1 << (int'(result_exponent) + 10));
    return (approximation * exact > 1.0) ? approximation * exact - 1.0
                                         : 1.0 - approximation * exact;
  endfunction

  // Check each output as it leaves the pipeline
  always_ff @(posedge clk) fresh <= en;

  initial
    forever begin
      real error;
      @(negedge clk);
      if (fresh && filled >= LATENCY) begin
        error = relative_error(pipe[LATENCY-1], mantissa, exponent);
        if (error > worst) worst = error;
        if (error > BOUND || mantissa < 10'd512) begin
          $error("x %0d: mantissa %0d exponent %0d, relative error %g", pipe[LATENCY-1], mantissa,
                 exponent, error);
          errors++;
        end
        checked++;
      end
    end

  always @(posedge clk) begin
    if (en) begin
      pipe   <= {pipe[LATENCY-2:0], x};
      filled <= filled + 1;
    end
  end

  task automatic apply(logic [IN_W-1:0] value);
    @(negedge clk);
    while ($urandom_range(
        4
    ) == 0) begin
      en = 1'b0;
      @(negedge clk);
    end
    en = 1'b1;
    x  = value;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = -1;
    $display("reciprocal test, seed %0d", seed);
    en = 1'b0;
    x = '0;
    filled = 0;
    checked = 0;
    errors = 0;
    worst = 0.0;

    // Every exact mantissa and the small inputs below them
    $display("inputs 0 to 1023");
    for (int value = 0; value < 1024; value++) apply(IN_W'(value));

    // Every mantissa at every wider exponent, with random low bits
    $display("every mantissa at exponents 10 to %0d", IN_W - 1);
    for (int lead = 10; lead < IN_W; lead++) begin
      for (int value = 512; value < 1024; value++) begin
        apply((IN_W'(value) << (lead - 9)) | (IN_W'($urandom) & ((IN_W'(1) << (lead - 9)) - 1)));
        apply((IN_W'(value) << (lead - 9)) | ((IN_W'(1) << (lead - 9)) - 1));
      end
    end

    $display("%0d random inputs", RANDOM_INPUTS);
    for (int sample = 0; sample < RANDOM_INPUTS; sample ++) begin
      apply(IN_W'($urandom) >> $urandom_range(IN_W - 1));
    end

    @(negedge clk);
    en = 1'b1;
    repeat (LATENCY + 1) @(negedge clk);
    if (errors != 0) $fatal(1, "%0d of %0d results wrong", errors, checked);
    $display("%0d results checked, worst relative error %g (bound %g)", checked, worst, BOUND);
    $display("PASS");
    $finish;
  end

endmodule
