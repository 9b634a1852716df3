// Shading testbench

module tb_shading;
  import klt_pkg::*;

  localparam int unsigned MAX_FRAME = 4096;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned CFG_W = $bits(geom_cfg_t) + $bits(shading_cfg_t);
  localparam int unsigned WATCHDOG = 2000000;

  typedef struct packed {
    logic sof;
    logic eol;
    logic [1:0][PIX_W-1:0] data;
  } expect_t;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  shading_cfg_t cfg;

  klt_frame_if frame ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(PIX_W)) out ();
  klt_tbl_if #(
      .LANES (SHD_BANKS),
      .ADDR_W(9),
      .DATA_W(2 * SHD_GAIN_W)
  ) tbl ();
  klt_fault_if fault ();

  klt_shading u_dut (
      .clk  (clk),
      .rst  (rst),
      .geom (geom),
      .cfg  (cfg),
      .frame(frame),
      .tbl  (tbl),
      .in   (in),
      .out  (out),
      .fault(fault)
  );

  string vectors;
  logic [31:0] case_count[1];
  logic [CFG_W-1:0] case_cfg[1];
  logic [2*LIN_W-1:0] stimulus[MAX_FRAME];
  logic [2*PIX_W-1:0] response[MAX_FRAME];
  logic [SHD_BANKS*2*SHD_GAIN_W-1:0] grid[SHD_BANK_WORDS];
  expect_t expected[$];
  int pairs;
  int errors;
  int cycles;
  int seed;
  int seen_pairs;
  int seen_faults;
  int seen_corrected;
  int seen_errors;
  int stalls;
  int taken;
  int ready_percent;
  int gap_percent;
  bit compare_enable;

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

  // Random output backpressure
  always @(posedge clk) begin
    out.ready <= ($urandom_range(99) < ready_percent);
  end

  // Compare every output pair
  always @(posedge clk) begin
    if (!rst) begin
      seen_faults += (fault.fault != '0);
      seen_errors += fault.fault[FLT_ECC_CONFIG];
      seen_corrected += fault.corrected;
      stalls += (in.valid && !in.ready && taken != 0);
      taken += (in.valid && in.ready);
      if (out.valid && out.ready && compare_enable) begin
        seen_pairs++;
        if (expected.size() == 0) begin
          $error("unexpected pair %h", out.data);
          errors++;
        end else begin
          expect_t want;
          want = expected.pop_front();
          if (want.data !== out.data || want.sof !== out.sof || want.eol !== out.eol) begin
            $error("pair %0d: got %h sof %b eol %b, expected %h sof %b eol %b", seen_pairs,
                   out.data, out.sof, out.eol, want.data, want.sof, want.eol);
            errors++;
          end
        end
      end
    end
  end

  task automatic load_case(int index);
    string base;
    base = $sformatf("%s/case%0d", vectors, index);
    $readmemh({base, ".cfg"}, case_cfg);
    {geom, cfg} = case_cfg[0];
    pairs = int'(geom.width) * int'(geom.height) / 2;
    $readmemh({base, ".in"}, stimulus, 0, pairs - 1);
    $readmemh({base, ".out"}, response, 0, pairs - 1);
    $readmemh({base, ".grid"}, grid);
    $display("case %0d: %0dx%0d, cycle %0d", index, geom.width, geom.height, cycles);
  endtask

  // Queue the expected pairs of the loaded case
  task automatic expect_frame();
    int per_row;
    per_row = int'(geom.width) / 2;
    for (int pair = 0; pair < pairs; pair++) begin
      expect_t want;
      want.sof  = (pair == 0);
      want.eol  = ((pair % per_row) == per_row - 1);
      want.data = response[pair];
      expected.push_back(want);
    end
  endtask

  // Drive pairs first to last - 1 of the loaded case with random gaps
  task automatic drive(int first, int last);
    int per_row;
    per_row = int'(geom.width) / 2;
    for (int pair = first; pair < last; pair++) begin
      bit taken;
      while ($urandom_range(99) < gap_percent) @(posedge clk);

      // Drive at the falling edge and hold until a rising edge takes the pair
      @(negedge clk);
      in.valid = 1'b1;
      in.sof   = (pair == 0);
      in.eol   = ((pair % per_row) == per_row - 1);
      in.data  = stimulus[pair];
      do begin
        taken = in.ready;
        @(posedge clk);
        if (!taken) @(negedge clk);
      end while (!taken);
      #1 in.valid = 1'b0;
    end
  endtask

  // Copy the grid into the active table as the register block does
  task automatic write_table();
    @(negedge clk);
    tbl.table_ready = 1'b0;
    for (int addr = 0; addr < SHD_BANK_WORDS; addr++) begin
      bit taken;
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

  // Read a few words back through the table port; data follow two cycles
  // after the transfer
  task automatic read_table(int count);
    @(negedge clk);
    for (int index = 0; index < count; index++) begin
      int addr;
      bit taken;
      addr = $urandom_range(SHD_BANK_WORDS - 1);
      tbl.valid = 1'b1;
      tbl.we = 1'b0;
      tbl.addr = 9'(addr);
      do begin
        taken = tbl.ready;
        @(negedge clk);
      end while (!taken);
      tbl.valid = 1'b0;
      @(negedge clk);
      if (!tbl.rvalid || tbl.rdata !== grid[addr] || tbl.rerror !== '0) begin
        $error("table read of word %0d: rvalid %b, got %h, expected %h", addr, tbl.rvalid,
               tbl.rdata, grid[addr]);
        errors++;
      end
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

  task automatic run_case(int index, int repeats = 1);
    load_case(index);
    write_table();
    read_table(4);
    tbl.table_ready = 1'b1;
    for (int count = 0; count < repeats; count++) begin
      expect_frame();
      drive(0, pairs);
    end
    wait_idle();
  endtask

  initial begin
    int cases;
    int clean_faults;
    int start_stalls;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/shading";
    process::self().srandom(seed);
    $display("shading test, seed %0d, vectors %s", seed, vectors);
    errors = 0;
    cycles = 0;
    seen_pairs = 0;
    seen_faults = 0;
    seen_corrected = 0;
    seen_errors = 0;
    stalls = 0;
    taken = 0;
    ready_percent = 75;
    gap_percent = 15;
    compare_enable = 1'b1;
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
    in.valid = 1'b1;
    in.sof = 1'b1;
    in.eol = 1'b0;
    in.data = stimulus[0];
    repeat (5) @(posedge clk);
    if (in.ready !== 1'b0) begin
      $error("in.ready high in reset");
      errors++;
    end
    rst <= 1'b0;
    expect_frame();
    begin
      bit taken;
      do begin
        @(negedge clk);
        taken = in.ready;
        @(posedge clk);
      end while (!taken);
    end
    #1 in.valid = 1'b0;

    // The frame is held while the table is not ready
    write_table();
    repeat (100) @(posedge clk);
    if (out.valid || u_dut.valid != '0) begin
      $error("frame started with table_ready low");
      errors++;
    end
    read_table(8);
    tbl.table_ready = 1'b1;
    drive(1, pairs);
    wait_idle();

    // Every case, the first one twice back to back
    for (int index = 0; index < cases; index++) run_case(index, (index == 0) ? 2 : 1);

    // Full rate with no backpressure
    $display("full rate");
    ready_percent = 100;
    gap_percent   = 0;
    load_case(cases - 1);
    write_table();
    tbl.table_ready = 1'b1;
    expect_frame();
    stalls = 0;
    taken  = 0;
    fork
      drive(0, pairs);
      begin
        int first;
        @(posedge clk iff (in.valid && in.ready));
        first = cycles;
        @(posedge clk iff (out.valid && out.ready));
        start_stalls = stalls;
        $display("full rate: first output %0d cycles after the first input pair, %0d stall cycles",
                 cycles - first, start_stalls);
      end
    join
    $display("full rate: %0d pairs taken, %0d stall cycles after the first output, %0d rows",
             taken, stalls - start_stalls, geom.height);
    if (stalls - start_stalls > 2 * int'(geom.height)) begin
      $error("%0d stall cycles in a frame of %0d rows", stalls - start_stalls, geom.height);
      errors++;
    end
    wait_idle();
    run_case(cases - 1, 2);
    ready_percent = 75;
    gap_percent   = 15;

    // Flush in mid-frame, then a clean frame
    $display("flush in mid-frame");
    load_case(1 % cases);
    compare_enable = 1'b0;
    drive(0, pairs / 2);
    repeat (3) @(posedge clk);
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
    @(posedge clk);
    if (!frame.idle && !in.valid) begin
      $error("not idle after flush");
      errors++;
    end
    compare_enable = 1'b1;
    run_case(1 % cases);

    // Reset in mid-frame, then a frame from the first cycle after reset
    $display("reset in mid-frame");
    load_case(2 % cases);
    compare_enable = 1'b0;
    drive(0, pairs / 3);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    compare_enable = 1'b1;
    run_case(2 % cases);

    // A single-bit error in the active grid is corrected and counted
    $display("single-bit grid error");
    clean_faults = seen_faults;
    load_case(1 % cases);
    write_table();
    u_dut.u_grid.g_lane[0].u_ram.g_macros.g_row[0].g_column[0].u_macro.mem[5][3] ^= 1'b1;
    tbl.table_ready = 1'b1;
    seen_corrected  = 0;
    expect_frame();
    drive(0, pairs);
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
    compare_enable = 1'b0;
    drive(0, pairs);
    repeat (200) @(posedge clk);
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
    if (seen_errors == 0) begin
      $error("double-bit grid error raised no configuration fault");
      errors++;
    end
    seen_faults = clean_faults;
    expected.delete();
    compare_enable = 1'b1;
    run_case(1 % cases);

    // Heavy backpressure
    $display("heavy backpressure");
    ready_percent = 30;
    run_case(0);

    clean_faults = seen_faults;
    if (clean_faults != 0) begin
      $error("%0d cycles with faults on clean frames", clean_faults);
      errors++;
    end
    $display("%0d pairs compared, %0d cycles", seen_pairs, cycles);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "shading test failed");
    end
    $finish;
  end

endmodule
