// Merge unit testbench

module tb_hdr;
  import klt_pkg::*;

  localparam int unsigned MAX_BEATS = 160000;
  localparam int unsigned MAX_PAIRS = 80000;
  localparam int unsigned MAX_CASES = 32;
  localparam int unsigned CFG_W = $bits(geom_cfg_t) + $bits(hdr_cfg_t);
  localparam int unsigned BEAT_W = 2 + EXP_W + 2 * RAW_W;
  localparam int unsigned CODE_W = 2 * RAW_W + RAM_CHECK_W;
  localparam int unsigned WATCHDOG = 20000000;

  typedef struct packed {
    logic sof;
    logic eol;
    logic [1:0][LIN_W-1:0] data;
  } expect_t;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  hdr_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame ();
  klt_exp_if in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();
  klt_lines_if lines ();
  klt_fault_if fault ();

  klt_hdr u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .in      (in),
      .out     (out),
      .lines   (lines),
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

  string vectors;
  logic [31:0] case_count[1];
  logic [31:0] case_size[2];
  logic [CFG_W-1:0] case_cfg[1];
  logic [BEAT_W-1:0] stimulus[MAX_BEATS];
  logic [2*LIN_W-1:0] response[MAX_PAIRS];
  expect_t expected[$];
  int beats;
  int pairs;
  int count;
  int ready_percent;
  int gap_percent;
  bit compare_enable;
  int errors;
  int cycles;
  int seed;
  int seen_pairs;
  int stalls;
  int taken;
  int seen_faults;
  int seen_errors;
  int seen_corrected;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] model_lines;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("watchdog: %0d pairs still expected", expected.size());
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // Apply random output backpressure
  always @(posedge clk) begin
    out.ready <= ($urandom_range(99) < ready_percent);
  end

  // Count input stalls and fault reports
  always @(posedge clk) begin
    if (!rst) begin
      stalls += (in.valid && !in.ready && taken != 0);
      taken += (in.valid && in.ready);
      seen_faults += (fault.fault != '0);
      seen_errors += fault.fault[FLT_ECC_DATA];
      seen_corrected += fault.corrected;
    end
  end

  // Compare every output pair
  always @(posedge clk) begin
    if (!rst && out.valid && out.ready && compare_enable) begin
      seen_pairs++;
      if (expected.size() == 0) begin
        $error("unexpected pair %h", out.data);
        errors++;
      end else begin
        expect_t want;
        want = expected.pop_front();
        if (want.data !== out.data || want.sof !== out.sof || want.eol !== out.eol) begin
          $error("pair %0d: got %h sof %b eol %b, expected %h sof %b eol %b", seen_pairs, out.data,
                 out.sof, out.eol, want.data, want.sof, want.eol);
          errors++;
        end
      end
    end
  end

  // Follow the line counters from the input handshakes
  always @(posedge clk) begin
    if (rst || frame.flush) begin
      model_lines <= '0;
    end else if (in.valid && in.ready) begin
      for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
        if (in.sof && in.exposure == 0) model_lines[exposure] <= '0;
        if (in.eol && in.exposure == exposure && exposure < count) begin
          model_lines[exposure] <= ((in.sof && in.exposure == 0) ? '0 : model_lines[exposure]) + 1'b1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst && lines.lines !== model_lines) begin
      $error("line counters %h, expected %h", lines.lines, model_lines);
      errors++;
    end
  end

  task automatic load_case(int index);
    string base;
    base = $sformatf("%s/case%0d", vectors, index);
    $readmemh({base, ".cfg"}, case_cfg);
    $readmemh({base, ".size"}, case_size);
    {geom, cfg} = case_cfg[0];
    beats = int'(case_size[0]);
    pairs = int'(case_size[1]);
    count = (cfg.exposures == 0) ? 1 : int'(cfg.exposures);
    if (beats > MAX_BEATS || pairs > MAX_PAIRS) $fatal(1, "case %0d too large", index);
    $readmemh({base, ".in"}, stimulus, 0, beats - 1);
    $readmemh({base, ".out"}, response, 0, pairs - 1);
    $display("case %0d: %0dx%0d, E %0d, %0d beats, cycle %0d", index, geom.width, geom.height,
             count, beats, cycles);
  endtask

  // Queue the merged pairs of the loaded frame
  function automatic void expect_frame();
    int row_pairs;
    row_pairs = int'(geom.width) / 2;
    for (int pair = 0; pair < pairs; pair++) begin
      expect_t want;
      want.sof  = (pair == 0);
      want.eol  = ((pair % row_pairs) == row_pairs - 1);
      want.data = response[pair];
      expected.push_back(want);
    end
  endfunction

  // Drive beats first to last - 1 with random gaps
  task automatic drive(int first, int last);
    for (int beat = first; beat < last; beat++) begin
      bit done;
      while ($urandom_range(99) < gap_percent) @(posedge clk);
      @(negedge clk);
      {in.sof, in.eol, in.exposure, in.data} = stimulus[beat];
      in.valid = 1'b1;
      do begin
        done = in.ready;
        @(posedge clk);
        if (!done) @(negedge clk);
      end while (!done);
      #1 in.valid = 1'b0;
    end
  endtask

  task automatic wait_idle();
    int still;
    still = 0;
    while (still < 20) begin
      @(posedge clk);
      if (frame.idle && expected.size() == 0 && !out.valid) still++;
      else still = 0;
    end
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    frame.flush = 1'b1;
    @(negedge clk);
    frame.flush = 1'b0;
  endtask

  // Every line of every exposure has been counted at the frame end
  task automatic check_lines(string what);
    for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
      int want;
      want = (exposure < count) ? int'(geom.height) : 0;
      if (int'(lines.lines[exposure]) != want) begin
        $error("%s: exposure %0d counted %0d lines, expected %0d", what, exposure,
               lines.lines[exposure], want);
        errors++;
      end
    end
  endtask

  task automatic run_case(int index, int repeats = 1);
    load_case(index);
    for (int round = 0; round < repeats; round++) begin
      expect_frame();
      drive(0, beats);
      wait_idle();
      check_lines($sformatf("case %0d", index));
    end
  endtask

  // Flip one word of a bank through the request port
  task automatic inject_bank(int index, int bank, bit double_flip);
    int bit_index;
    int after;
    int clean_faults;
    string what;
    bit_index = $urandom_range(CODE_W - 1 - int'(double_flip));
    load_case(index);
    after = $urandom_range(beats / 3);
    what = $sformatf("%s flip of bit %0d in bank %0d", double_flip ? "double" : "single", bit_index,
                     bank);
    clean_faults = seen_faults;
    seen_corrected = 0;
    seen_errors = 0;
    u_injection.restart();
    compare_enable = !double_flip;
    if (!double_flip) expect_frame();
    fork
      drive(0, beats);
      begin
        repeat (after) @(posedge clk iff (in.valid && in.ready));
        @(negedge clk);
        u_injection.arm(inj_target_e'(int'(INJ_STORE_BANK0) + bank), bit_index, double_flip);
      end
    join
    if (double_flip) repeat (100) @(posedge clk);
    else wait_idle();
    $display("%s after %0d beats: %0d reports, %0d corrected, %0d data faults", what, after,
             u_injection.reports, seen_corrected, seen_errors);
    u_injection.check(what, 1);
    if (double_flip) begin
      if (seen_errors == 0 || seen_corrected != 0) begin
        $error("%s: %0d data faults, %0d corrected", what, seen_errors, seen_corrected);
        errors++;
      end
      pulse_flush();
      expected.delete();
      seen_faults = clean_faults;
      compare_enable = 1'b1;
      run_case(index);
    end else if (seen_corrected == 0 || seen_faults != clean_faults) begin
      $error("%s: %0d corrected, %0d fault cycles", what, seen_corrected,
             seen_faults - clean_faults);
      errors++;
    end
  endtask

  initial begin
    int cases;
    int flush_case;
    int inject_case;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/hdr/small";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 75;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 15;
    process::self().srandom(seed);
    $display("merge unit test, seed %0d, vectors %s, ready %0d%%, gaps %0d%%", seed, vectors,
             ready_percent, gap_percent);
    errors = 0;
    cycles = 0;
    seen_pairs = 0;
    seen_faults = 0;
    seen_errors = 0;
    seen_corrected = 0;
    stalls = 0;
    taken = 0;
    compare_enable = 1'b1;
    u_injection.clear();
    $readmemh({vectors, "/cases.hex"}, case_count);
    cases = int'(case_count[0]);
    if (cases < 1 || cases > MAX_CASES) $fatal(1, "bad case count %0d in %s", cases, vectors);

    frame.flush = 1'b0;
    in.valid = 1'b0;
    in.sof = 1'b0;
    in.eol = 1'b0;
    in.exposure = '0;
    in.data = '0;

    load_case(0);
    rst = 1'b1;
    repeat (5) @(posedge clk);
    if (in.ready !== 1'b0) begin
      $error("in.ready high in reset");
      errors++;
    end
    @(negedge clk);
    rst = 1'b0;

    // Every case, the first one twice back to back
    for (int index = 0; index < cases; index++) run_case(index, (index == 0) ? 2 : 1);

    // Full rate with no backpressure
    if ($test$plusargs("full_rate")) begin
      int saved_ready;
      int saved_gap;
      saved_ready = ready_percent;
      saved_gap = gap_percent;
      ready_percent = 100;
      gap_percent = 0;
      repeat (3) @(posedge clk);
      load_case(cases - 1);
      expect_frame();
      stalls = 0;
      taken  = 0;
      fork
        drive(0, beats);
        begin
          int first;
          @(posedge clk iff (in.valid && in.ready && in.exposure == count - 1));
          first = cycles;
          @(posedge clk iff (out.valid && out.ready));
          $display("full rate: first merged pair %0d cycles after its input beat", cycles - first);
        end
      join
      wait_idle();
      $display("full rate: %0d beats taken with %0d stall cycles", taken, stalls);
      if (stalls != 0) begin
        $error("%0d input stall cycles at full rate", stalls);
        errors++;
      end
      ready_percent = saved_ready;
      gap_percent   = saved_gap;
    end

    // Flush in mid-frame, then the same frame clean
    if ($value$plusargs("flush=%d", flush_case)) begin
      $display("flush in mid-frame");
      load_case(flush_case);
      compare_enable = 1'b0;
      drive(0, beats / 2);
      repeat (3) @(posedge clk);
      pulse_flush();
      if (!frame.idle || lines.lines != '0) begin
        $error("after flush: idle %b, line counters %h", frame.idle, lines.lines);
        errors++;
      end
      expected.delete();
      compare_enable = 1'b1;
      run_case(flush_case);
    end

    // Single and double flips in every bank
    if ($value$plusargs("inject=%d", inject_case)) begin
      $display("injection requests");
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        inject_bank(inject_case, bank, 1'b0);
        inject_bank(inject_case, bank, 1'b1);
      end
    end

    if (seen_faults != 0) begin
      $error("%0d cycles with faults on clean frames", seen_faults);
      errors++;
    end
    errors += u_injection.errors;
    $display("%0d pairs compared, %0d cycles", seen_pairs, cycles);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "merge unit test failed");
    end
    $finish;
  end

endmodule
