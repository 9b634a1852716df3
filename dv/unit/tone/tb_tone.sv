// Tone unit testbench

module tb_tone;
  import klt_pkg::*;

  localparam int unsigned MAX_FRAME = 4096;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned MAX_FRAMES = 16;
  localparam int unsigned CFG_W = $bits(geom_cfg_t) + $bits(tone_cfg_t);
  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned CODE_W = TONE_WORD_W + RAM_CHECK_W;

  // Frame actions of the vector files
  localparam int RUN = 0;
  localparam int FLUSH = 1;
  localparam int SINGLE_ROW0 = 2;
  localparam int SINGLE_ROW1 = 3;
  localparam int DOUBLE_ROW0 = 4;
  localparam int DOUBLE_ROW1 = 5;
  localparam int NO_BUILDER = 'hFF;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  tone_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame ();
  klt_tone_if seq ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(PIX_W)) out ();
  klt_fault_if fault ();

  klt_tone u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .seq     (seq),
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
      .OUT_LANE_W(PIX_W),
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
  logic [31:0] frame_list[1+MAX_FRAMES];
  int frame_counts[MAX_FRAMES];
  int pairs;
  int errors;
  int cycles;
  int seed;
  int granted;
  int seen_faults;
  int seen_corrected;
  int seen_errors;
  bit start_in_flight;
  int starts_kept;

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

  task automatic load_case(int index);
    string base;
    base = $sformatf("%s/case%0d", vectors, index);
    $readmemh({base, ".cfg"}, case_cfg);
    {geom, cfg} = case_cfg[0];
    $readmemh({base, ".frames"}, frame_list);
    $display("case %0d: %0dx%0d, strength %0d, %0d frames, cycle %0d", index, geom.width,
             geom.height, cfg.strength, frame_list[0], cycles);
  endtask

  task automatic load_frame(int index, int count);
    string base;
    base = $sformatf("%s/case%0d_f%0d", vectors, index, count);
    u_stream.load({base, ".in"}, {base, ".out"}, int'(geom.width), int'(geom.height));
    pairs = u_stream.pairs;
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Flush the unit, which ends the frame in flight
  task automatic pulse_flush();
    @(negedge clk);
    frame.flush   = 1'b1;
    seq.in_flight = 1'b0;
    @(negedge clk);
    frame.flush = 1'b0;
  endtask

  // Grant the next frame and check the grid that will map it
  task automatic grant(int count, int builder);
    @(negedge clk);
    seq.frame_count = 32'(granted);
    seq.grant = 1'b1;
    @(negedge clk);
    seq.grant = 1'b0;
    seq.in_flight = 1'b1;
    frame_counts[count] = granted;
    granted++;
    @(negedge clk);
    if (builder == NO_BUILDER) begin
      if (seq.grid_valid !== 1'b0) begin
        $error("frame %0d: grid valid, expected none", count);
        errors++;
      end
    end else if (seq.grid_valid !== 1'b1 || seq.grid_frame !== 24'(frame_counts[builder])) begin
      $error("frame %0d: grid valid %b from frame %0d, expected frame %0d", count, seq.grid_valid,
             seq.grid_frame, frame_counts[builder]);
      errors++;
    end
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

  // Stream a frame until its end, or until a double-bit error is reported
  task automatic drive_until_fault();
    fork
      begin : g_drive
        u_stream.drive(0, pairs);
      end
      begin : g_watch
        @(posedge clk iff fault.fault[FLT_ECC_DATA]);
      end
    join_any
    disable fork;
    #1 in.valid = 1'b0;
  endtask

  task automatic run_frame(int index, int count);
    int action;
    int builder;
    builder = int'(frame_list[1+count]) & 'hFF;
    action  = int'(frame_list[1+count] >> 8);
    load_frame(index, count);
    grant(count, builder);
    seen_corrected = 0;
    seen_errors = 0;
    case (action)
      RUN: begin
        u_stream.expect_frame();
        u_stream.drive(0, pairs);
        wait_idle();

        // Write START once the pass is eligible and the frame still drains
        // behind the unit. The next frame must still be mapped with its grid.
        if (start_in_flight && count + 1 < int'(frame_list[0]) &&
            (int'(frame_list[2+count]) & 'hFF) == count) begin
          if (u_dut.u_grid.eligible !== 1'b1) begin
            $error("frame %0d: pass not eligible at its end", count);
            errors++;
          end
          $display("  frame %0d: START with the frame in flight", count);
          pulse(seq.start);
          starts_kept++;
        end
      end
      FLUSH: begin
        $display("  frame %0d: flush in mid-frame", count);
        u_stream.compare_enable = 1'b0;
        u_stream.drive(0, pairs / 2);
        repeat (5) @(posedge clk);
        pulse_flush();
        u_stream.drop_expected();
        u_stream.compare_enable = 1'b1;
        wait_idle();
      end
      SINGLE_ROW0, SINGLE_ROW1: begin
        int bit_index;
        inj_target_e target;
        bit_index = $urandom_range(CODE_W - 1);
        target = (action == SINGLE_ROW0) ? INJ_TONE_ROW0 : INJ_TONE_ROW1;
        u_injection.restart();
        u_injection.arm(target, bit_index, 1'b0);
        u_stream.expect_frame();
        u_stream.drive(0, pairs);
        wait_idle();
        u_injection.check($sformatf("single flip of bit %0d in target %0d", bit_index, target), 1);
        $display("  frame %0d: single flip of bit %0d in target %0d, %0d corrected", count,
                 bit_index, target, seen_corrected);
        if (seen_corrected == 0 || seen_errors != 0) begin
          $error("single flip: %0d corrected, %0d uncorrectable", seen_corrected, seen_errors);
          errors++;
        end
      end
      DOUBLE_ROW0, DOUBLE_ROW1: begin
        int bit_index;
        inj_target_e target;
        bit_index = $urandom_range(CODE_W - 2);
        target = (action == DOUBLE_ROW0) ? INJ_TONE_ROW0 : INJ_TONE_ROW1;
        u_injection.restart();
        u_injection.arm(target, bit_index, 1'b1);
        u_stream.compare_enable = 1'b0;
        drive_until_fault();
        repeat (3) @(posedge clk);
        pulse_flush();
        u_injection.check($sformatf("double flip of bit %0d in target %0d", bit_index, target), 1);
        $display("  frame %0d: double flip of bit %0d in target %0d, %0d uncorrectable", count,
                 bit_index, target, seen_errors);
        if (seen_errors == 0) begin
          $error("double flip raised no ECC_DATA");
          errors++;
        end
        u_stream.drop_expected();
        u_stream.compare_enable = 1'b1;
        wait_idle();
      end
      default: $fatal(1, "bad frame action %0d", action);
    endcase
    seq.in_flight = 1'b0;
  endtask

  // Start the grid afresh, then run every frame of the case
  task automatic run_case(int index);
    int faults_before;
    load_case(index);
    pulse(seq.start);
    faults_before = seen_faults;
    for (int count = 0; count < int'(frame_list[0]); count++) begin
      int action;
      action = int'(frame_list[1+count] >> 8);
      run_frame(index, count);
      if (action == RUN || action == SINGLE_ROW0 || action == SINGLE_ROW1) begin
        if (seen_faults != faults_before) begin
          $error("case %0d frame %0d: fault on a clean frame", index, count);
          errors++;
        end
      end
      faults_before = seen_faults;
    end
  endtask

  initial begin
    int cases;
    int limit;
    int start_stalls;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/tone";
    process::self().srandom(seed);
    $display("tone test, seed %0d, vectors %s", seed, vectors);
    errors = 0;
    cycles = 0;
    granted = 0;
    seen_faults = 0;
    seen_corrected = 0;
    seen_errors = 0;
    start_in_flight = 1'b0;
    starts_kept = 0;
    u_injection.clear();
    u_stream.ready_percent = 75;
    u_stream.gap_percent   = 15;
    $readmemh({vectors, "/cases.hex"}, case_count);
    cases = int'(case_count[0]);
    if (cases < 1 || cases > MAX_CASES) $fatal(1, "bad case count %0d in %s", cases, vectors);
    if ($value$plusargs("cases=%d", limit)) cases = (limit < cases) ? limit : cases;

    frame.flush = 1'b0;
    seq.grant = 1'b0;
    seq.frame_count = '0;
    seq.start = 1'b0;
    seq.in_flight = 1'b0;
    seq.test_start = 1'b0;
    seq.test_end = 1'b0;
    in.valid = 1'b0;
    in.sof = 1'b0;
    in.eol = 1'b0;
    in.data = '0;

    load_case(0);
    rst = 1'b1;
    repeat (5) @(posedge clk);
    if (in.ready !== 1'b0) begin
      $error("in.ready high in reset");
      errors++;
    end
    rst <= 1'b0;
    repeat (5) @(posedge clk);

    // Every case with random gaps and backpressure
    for (int index = 0; index < cases; index++) run_case(index);

    // Full rate with no backpressure: back-to-back lines
    $display("full rate");
    u_stream.ready_percent = 100;
    u_stream.gap_percent   = 0;
    load_case(1);
    pulse(seq.start);
    load_frame(1, 0);
    grant(0, NO_BUILDER);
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
        start_stalls = u_stream.stalls;
        $display("full rate: first output %0d cycles after the first input pair", cycles - first);
      end
    join
    $display("full rate: %0d pairs taken, %0d stall cycles", u_stream.taken, u_stream.stalls);
    if (u_stream.stalls != 0) begin
      $error("%0d input stall cycles inside a frame at full rate", u_stream.stalls);
      errors++;
    end
    wait_idle();
    seq.in_flight = 1'b0;
    for (int count = 1; count < int'(frame_list[0]); count++) run_frame(1, count);

    // Heavy backpressure, with a START after each frame's pass
    $display("heavy backpressure, START with each frame in flight");
    u_stream.ready_percent = 30;
    u_stream.gap_percent = 5;
    start_in_flight = 1'b1;
    run_case(2);
    start_in_flight = 1'b0;
    if (starts_kept == 0) begin
      $error("no START met an eligible pass with the frame in flight");
      errors++;
    end

    if (u_dut.fault.fault != '0) begin
      $error("fault still raised at the end");
      errors++;
    end
    errors += u_stream.errors + u_injection.errors;
    $display("%0d pairs compared, %0d frames granted, %0d cycles", u_stream.seen_pairs, granted,
             cycles);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tone test failed");
    end
    $finish;
  end

endmodule
