// Front-end testbench

module tb_frontend;
  import klt_pkg::*;

  localparam int unsigned MAX_FRAME = 4096;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned CFG_W = $bits(geom_cfg_t) + $bits(frontend_cfg_t);
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned MAX_INJ_BIT = 18;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  frontend_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();
  klt_fault_if fault ();

  klt_frontend u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .in      (in),
      .out     (out),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

  klt_tb_injection u_injection (
      .clk    (clk),
      .rst    (rst),
      .done   (inj_done),
      .request(inj)
  );

  klt_tb_stream #(
      .IN_LANE_W (LIN_W),
      .OUT_LANE_W(LIN_W),
      .MAX_PAIRS (MAX_FRAME)
  ) u_stream (
      .clk   (clk),
      .rst   (rst),
      .source(in),
      .sink  (out)
  );

  string vectors;
  logic [31:0] case_count[1];
  logic [CFG_W-1:0] case_cfg[1];
  int pairs;
  int errors;
  int cycles;
  int seed;
  int seen_faults;
  int seen_corrected;
  int seen_errors;
  int clean_faults;
  logic [2*LIN_W+7:0] inject_mask;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("watchdog: %0d pairs still expected", u_stream.pending());
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // Count fault reports
  always @(posedge clk) begin
    if (!rst) begin
      seen_faults += (fault.fault != '0);
      seen_errors += fault.fault[FLT_ECC_DATA];
      seen_corrected += fault.corrected;
    end
  end

  task automatic arm_injection(inj_target_e target, int bit_index, bit double_flip);
    @(negedge clk);
    u_injection.arm(target, bit_index, double_flip);
  endtask

  task automatic load_case(int index);
    string base;
    base = $sformatf("%s/case%0d", vectors, index);
    $readmemh({base, ".cfg"}, case_cfg);
    {geom, cfg} = case_cfg[0];
    u_stream.load({base, ".in"}, {base, ".out"}, int'(geom.width), int'(geom.height));
    pairs = u_stream.pairs;
    $display("case %0d: %0dx%0d, %s input, cycle %0d", index, geom.width, geom.height,
             cfg.linear_input ? "linear" : "companded", cycles);
  endtask

  task automatic wait_idle();
    int still;
    still = 0;
    while (still < 20) begin
      @(posedge clk);
      if (frame.idle && u_stream.pending() == 0 && !out.valid) still++;
      else still = 0;
    end
  endtask

  task automatic pulse_flush();
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
  endtask

  task automatic run_case(int index, int repeats = 1);
    load_case(index);
    for (int count = 0; count < repeats; count++) begin
      u_stream.expect_frame();
      u_stream.drive(0, pairs);
    end
    wait_idle();
  endtask

  // Flip bits of one line-buffer word as it is written
  task automatic inject_error(logic [2*LIN_W+7:0] mask, int after_writes);
    int writes;
    writes = 0;
    inject_mask = mask;
    while (writes <= after_writes) begin
      @(negedge clk);
      if (u_dut.u_linebuf.accept && !u_dut.black_slot.gen) writes++;
    end
    force u_dut.u_linebuf.inject = inject_mask;
    @(posedge clk);
    #1 release u_dut.u_linebuf.inject;
  endtask

  // Arm a flip through the request port part way into a frame
  task automatic inject_frame(int index, bit double_flip);
    int bit_index;
    int after;
    bit_index = $urandom_range(MAX_INJ_BIT);
    load_case(index);
    after = $urandom_range(pairs / 2);
    clean_faults = seen_faults;
    seen_corrected = 0;
    seen_errors = 0;
    u_injection.restart();
    u_stream.compare_enable = !double_flip;
    if (!double_flip) u_stream.expect_frame();
    fork
      u_stream.drive(0, pairs);
      begin
        repeat (after) @(posedge clk iff (in.valid && in.ready));
        arm_injection(INJ_FRONTEND_ROW, bit_index, double_flip);
      end
    join
    if (double_flip) repeat (200) @(posedge clk);
    else wait_idle();
    $display("%s flip of bit %0d after %0d pairs: %0d reports, %0d corrected, %0d data faults",
             double_flip ? "double" : "single", bit_index, after, u_injection.reports,
             seen_corrected, seen_errors);
    u_injection.check($sformatf("%s flip", double_flip ? "double" : "single"), 1);
    if (double_flip) begin
      if (seen_errors == 0) begin
        $error("injected double flip raised no data fault");
        errors++;
      end
      pulse_flush();
      seen_faults = clean_faults;
      u_stream.compare_enable = 1'b1;
      run_case(index);
    end else if (seen_corrected == 0 || seen_faults != clean_faults) begin
      $error("injected single flip: %0d corrected, %0d fault cycles", seen_corrected,
             seen_faults - clean_faults);
      errors++;
    end
  endtask

  // A request for another store leaves the line buffer alone
  task automatic foreign_frame(int index);
    u_injection.restart();
    seen_corrected = 0;
    arm_injection(INJ_GREEN_ROW, 3, 1'b1);
    run_case(index);
    u_injection.check("request for another store", 0);
    if (seen_corrected != 0) begin
      $error("request for another store: %0d corrected", seen_corrected);
      errors++;
    end
    u_injection.disarm();
  endtask

  initial begin
    int cases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/frontend";
    process::self().srandom(seed);
    $display("front-end test, seed %0d, vectors %s", seed, vectors);
    errors = 0;
    cycles = 0;
    seen_faults = 0;
    seen_corrected = 0;
    seen_errors = 0;
    u_injection.clear();
    u_stream.ready_percent = 75;
    u_stream.gap_percent   = 15;
    $readmemh({vectors, "/cases.hex"}, case_count);
    cases = int'(case_count[0]);
    if (cases < 1 || cases > MAX_CASES) $fatal(1, "bad case count %0d in %s", cases, vectors);

    frame.flush = 1'b0;
    in.valid = 1'b0;
    in.sof = 1'b0;
    in.eol = 1'b0;
    in.data = '0;

    // Present the first pair during reset and in the first cycle after it
    load_case(0);
    rst = 1'b1;
    u_stream.present(0);
    repeat (5) @(posedge clk);
    if (in.ready !== 1'b0) begin
      $error("in.ready high in reset");
      errors++;
    end
    rst <= 1'b0;
    u_stream.expect_frame();
    u_stream.wait_taken();
    u_stream.drive(1, pairs);
    wait_idle();

    // Every case, the first one twice back to back
    for (int index = 0; index < cases; index++) run_case(index, (index == 0) ? 2 : 1);

    // Full rate with no backpressure
    $display("full rate");
    u_stream.ready_percent = 100;
    u_stream.gap_percent   = 0;
    load_case(cases - 1);
    u_stream.expect_frame();
    u_stream.stalls = 0;
    u_stream.taken  = 0;
    fork
      u_stream.drive(0, pairs);
      begin
        int first;
        @(posedge clk iff (in.valid && in.ready));
        first = cycles;
        @(posedge clk iff (out.valid && out.ready));
        $display("full rate: first output %0d cycles after the first input pair", cycles - first);
      end
    join
    $display("full rate: %0d pairs taken with %0d stall cycles, %0d rows, %.3f pairs per clock",
             u_stream.taken, u_stream.stalls, geom.height,
             real'(u_stream.taken) / real'(u_stream.taken + u_stream.stalls));
    if (u_stream.stalls > 2 * int'(geom.height)) begin
      $error("%0d stall cycles in a frame of %0d rows", u_stream.stalls, geom.height);
      errors++;
    end
    wait_idle();
    run_case(cases - 1, 2);
    u_stream.ready_percent = 75;
    u_stream.gap_percent   = 15;

    // Flush in mid-frame, then a clean frame
    $display("flush in mid-frame");
    load_case(1 % cases);
    u_stream.compare_enable = 1'b0;
    u_stream.drive(0, pairs / 2);
    repeat (3) @(posedge clk);
    pulse_flush();
    @(posedge clk);
    if (!frame.idle && !in.valid) begin
      $error("not idle after flush");
      errors++;
    end
    u_stream.compare_enable = 1'b1;
    run_case(1 % cases);

    // Reset in mid-frame, then a frame from the first cycle after reset
    $display("reset in mid-frame");
    load_case(2 % cases);
    u_stream.compare_enable = 1'b0;
    u_stream.drive(0, pairs / 3);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    u_stream.compare_enable = 1'b1;
    run_case(2 % cases);

    // Single-bit errors are corrected and the frame stays exact
    $display("single-bit line-buffer errors");
    clean_faults   = seen_faults;
    seen_corrected = 0;
    load_case(1 % cases);
    u_stream.expect_frame();
    fork
      u_stream.drive(0, pairs);
      begin
        inject_error((2 * LIN_W + 8)'(1) << 5, 40);
        inject_error((2 * LIN_W + 8)'(1) << 44, 100);
        inject_error((2 * LIN_W + 8)'(1) << 30, 150);
      end
    join
    wait_idle();
    if (seen_corrected < 3 || seen_faults != clean_faults) begin
      $error("single-bit errors: %0d corrected, %0d fault cycles", seen_corrected,
             seen_faults - clean_faults);
      errors++;
    end

    // A double-bit error raises the data fault; a flush and a clean frame follow
    $display("double-bit line-buffer error");
    seen_errors = 0;
    u_stream.compare_enable = 1'b0;
    fork
      u_stream.drive(0, pairs);
      inject_error((2 * LIN_W + 8)'(3) << 7, 60);
    join
    repeat (200) @(posedge clk);
    pulse_flush();
    if (seen_errors == 0) begin
      $error("double-bit error raised no data fault");
      errors++;
    end
    seen_faults = clean_faults;
    u_stream.compare_enable = 1'b1;
    run_case(1 % cases);

    // Flips armed through the request port
    if ($test$plusargs("inject")) begin
      $display("injection requests");
      foreign_frame(0);
      inject_frame(1 % cases, 1'b0);
      inject_frame(2 % cases, 1'b1);
      inject_frame(0, 1'b0);
    end

    // Heavy backpressure
    $display("heavy backpressure");
    u_stream.ready_percent = 30;
    run_case(0);

    if (seen_faults != 0) begin
      $error("%0d cycles with faults on clean frames", seen_faults);
      errors++;
    end
    errors += u_stream.errors + u_injection.errors;
    $display("%0d pairs compared, %0d cycles", u_stream.seen_pairs, cycles);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "front-end test failed");
    end
    $finish;
  end

endmodule
