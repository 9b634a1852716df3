// Shading testbench

module tb_shading;
  import klt_pkg::*;

  localparam int unsigned MAX_FRAME = 4096;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned CFG_W = $bits(geom_cfg_t) + $bits(shading_cfg_t);
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned MAX_INJ_BIT = 18;
  localparam int unsigned READ_WORDS = 6;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  shading_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();
  klt_tbl_if #(
      .LANES (SHD_BANKS),
      .ADDR_W(9),
      .DATA_W(2 * SHD_GAIN_W)
  ) tbl ();
  klt_fault_if fault ();

  klt_shading u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .tbl     (tbl),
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
  logic [SHD_BANKS*2*SHD_GAIN_W-1:0] grid[SHD_BANK_WORDS];
  int pairs;
  int errors;
  int cycles;
  int seed;
  int seen_faults;
  int seen_corrected;
  int seen_errors;
  int clean_faults;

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
      seen_errors += fault.fault[FLT_ECC_CONFIG];
      seen_corrected += fault.corrected;
    end
  end

  task automatic load_case(int index);
    string base;
    base = $sformatf("%s/case%0d", vectors, index);
    $readmemh({base, ".cfg"}, case_cfg);
    {geom, cfg} = case_cfg[0];
    u_stream.load({base, ".in"}, {base, ".out"}, int'(geom.width), int'(geom.height));
    pairs = u_stream.pairs;
    $readmemh({base, ".grid"}, grid);
    $display("case %0d: %0dx%0d, cycle %0d", index, geom.width, geom.height, cycles);
  endtask

  // Copy the grid into the active table as the register block does, arming
  // an injection just before the write of word inject_addr when asked
  task automatic write_table(int inject_addr = -1, int bit_index = 0, bit double_flip = 1'b0);
    @(negedge clk);
    tbl.table_ready = 1'b0;
    for (int addr = 0; addr < SHD_BANK_WORDS; addr++) begin
      bit taken;
      if (addr == inject_addr) u_injection.arm(INJ_SHD_ACTIVE, bit_index, double_flip);
      tbl.valid = 1'b1;
      tbl.we = 1'b1;
      tbl.addr = 9'(addr);
      tbl.wdata = grid[addr];
      do begin
        taken = tbl.ready;
        @(negedge clk);
      end while (!taken);
    end
    tbl.valid = 1'b0;
    tbl.we = 1'b0;
  endtask

  // Read words back through the table port; data follow two cycles after
  // the transfer
  task automatic read_table(int count, int only_addr = -1, logic [SHD_BANKS-1:0] rerror = '0);
    @(negedge clk);
    for (int index = 0; index < count; index++) begin
      int addr;
      bit taken;
      addr = (only_addr < 0) ? $urandom_range(SHD_BANK_WORDS - 1) : only_addr;
      tbl.valid = 1'b1;
      tbl.we = 1'b0;
      tbl.addr = 9'(addr);
      do begin
        taken = tbl.ready;
        @(negedge clk);
      end while (!taken);
      tbl.valid = 1'b0;
      @(negedge clk);
      if (!tbl.rvalid || tbl.rerror !== rerror || (rerror == '0 && tbl.rdata !== grid[addr])) begin
        $error("table read of word %0d: rvalid %b, rerror %b, got %h, expected %h", addr,
               tbl.rvalid, tbl.rerror, tbl.rdata, grid[addr]);
        errors++;
      end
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

  task automatic pulse_flush();
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
  endtask

  task automatic run_case(int index, int repeats = 1);
    load_case(index);
    write_table();
    read_table(4);
    tbl.table_ready = 1'b1;
    for (int count = 0; count < repeats; count++) begin
      u_stream.expect_frame();
      u_stream.drive(0, pairs);
    end
    wait_idle();
  endtask

  // Arm a flip into lane 0 of one of the first grid words during the copy,
  // then read the word back and stream a frame over it
  task automatic inject_case(int index, bit double_flip);
    int bit_index;
    int addr;
    bit_index = $urandom_range(MAX_INJ_BIT);
    addr = $urandom_range(READ_WORDS - 1);
    load_case(index);
    clean_faults = seen_faults;
    u_injection.restart();
    write_table(addr, bit_index, double_flip);
    repeat (3) @(posedge clk);
    u_injection.check($sformatf("%s flip", double_flip ? "double" : "single"), 1);
    read_table(1, addr, double_flip ? SHD_BANKS'(1) : '0);
    tbl.table_ready = 1'b1;
    seen_corrected = 0;
    seen_errors = 0;
    u_stream.compare_enable = !double_flip;
    if (!double_flip) u_stream.expect_frame();
    u_stream.drive(0, pairs);
    if (double_flip) repeat (200) @(posedge clk);
    else wait_idle();
    $display("%s flip of bit %0d in word %0d: %0d corrected, %0d configuration faults",
             double_flip ? "double" : "single", bit_index, addr, seen_corrected, seen_errors);
    if (double_flip) begin
      if (seen_errors == 0) begin
        $error("injected double flip raised no configuration fault");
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

  // A request for another store leaves the grid alone
  task automatic foreign_case(int index);
    u_injection.restart();
    seen_corrected = 0;
    u_injection.arm(INJ_GAM_ACTIVE, 3, 1'b1);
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
    int start_stalls;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/shading";
    process::self().srandom(seed);
    $display("shading test, seed %0d, vectors %s", seed, vectors);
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
    tbl.valid = 1'b0;
    tbl.we = 1'b0;
    tbl.addr = '0;
    tbl.wdata = '0;
    tbl.table_ready = 1'b0;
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

    // The frame is held while the table is not ready
    write_table();
    repeat (100) @(posedge clk);
    if (out.valid || u_dut.valid != '0) begin
      $error("frame started with table_ready low");
      errors++;
    end
    read_table(8);
    tbl.table_ready = 1'b1;
    u_stream.drive(1, pairs);
    wait_idle();

    // Every case, the first one twice back to back
    for (int index = 0; index < cases; index++) run_case(index, (index == 0) ? 2 : 1);

    // Full rate with no backpressure
    $display("full rate");
    u_stream.ready_percent = 100;
    u_stream.gap_percent   = 0;
    load_case(cases - 1);
    write_table();
    tbl.table_ready = 1'b1;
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
        $display("full rate: first output %0d cycles after the first input pair, %0d stall cycles",
                 cycles - first, start_stalls);
      end
    join
    $display("full rate: %0d pairs taken, %0d stall cycles after the first output, %0d rows",
             u_stream.taken, u_stream.stalls - start_stalls, geom.height);
    if (u_stream.stalls - start_stalls > 2 * int'(geom.height)) begin
      $error("%0d stall cycles in a frame of %0d rows", u_stream.stalls - start_stalls,
             geom.height);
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

    // A single-bit error in the active grid is corrected and counted
    $display("single-bit grid error");
    clean_faults = seen_faults;
    load_case(1 % cases);
    write_table();
    u_dut.u_grid.g_lane[0].u_ram.g_macros.g_row[0].g_column[0].u_macro.mem[5][3] ^= 1'b1;
    tbl.table_ready = 1'b1;
    seen_corrected  = 0;
    u_stream.expect_frame();
    u_stream.drive(0, pairs);
    wait_idle();
    if (seen_corrected == 0 || seen_faults != clean_faults) begin
      $error("single-bit grid error: %0d corrected, %0d fault cycles", seen_corrected,
             seen_faults - clean_faults);
      errors++;
    end

    // A double-bit error raises the configuration fault
    $display("double-bit grid error");
    u_dut.u_grid.g_lane[0].u_ram.g_macros.g_row[0].g_column[0].u_macro.mem[5][20] ^= 1'b1;
    seen_errors = 0;
    u_stream.compare_enable = 1'b0;
    u_stream.drive(0, pairs);
    repeat (200) @(posedge clk);
    pulse_flush();
    if (seen_errors == 0) begin
      $error("double-bit grid error raised no configuration fault");
      errors++;
    end
    seen_faults = clean_faults;
    u_stream.drop_expected();
    u_stream.compare_enable = 1'b1;
    run_case(1 % cases);

    // Flips armed through the request port
    if ($test$plusargs("inject")) begin
      $display("injection requests");
      foreign_case(0);
      inject_case(1 % cases, 1'b0);
      inject_case(1 % cases, 1'b1);
      inject_case(0, 1'b0);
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
      $fatal(1, "shading test failed");
    end
    $finish;
  end

endmodule
