// Green reconstruction testbench

module tb_klt_green;
  import klt_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned CASES = 5;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned PIPE_SLACK = 24;
  localparam int unsigned MAX_INJ_BIT = 18;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  green_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame ();
  klt_pix_if #(.LANE_W(PIX_W)) pix_in ();
  klt_pix_if #(.LANE_W(2 * PIX_W)) pix_out ();
  klt_fault_if fault ();

  klt_green u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame.unit),
      .in      (pix_in.snk),
      .out     (pix_out.src),
      .fault   (fault.src),
      .inj     (inj),
      .inj_done(inj_done)
  );

  klt_tb_injection u_injection (
      .clk    (clk),
      .rst    (rst),
      .done   (inj_done),
      .request(inj)
  );

  // Frames from the vector file
  int frame_count;
  int frame_width[$];
  int frame_height[$];
  int frame_bayer[$];
  int frame_ratio[$];
  int frame_t1[$];
  int frame_t2[$];
  int frame_de[$];
  int frame_base[$];
  int sample[$];
  int expected[$];

  // Run settings
  int seed;
  int stall_percent;
  int backpressure_percent;
  int reset_frame;
  int flush_frame;
  int single_frame;
  int stray_frame;
  int double_frame;
  int inject_frame;

  // Checking state
  int current;
  bit checking;
  bit discard;
  int out_index;
  int errors;
  int pairs_checked;
  longint cycle;
  int case_hits[CASES+1];
  int corrected_total;
  int fault_total;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
  end

  task automatic load_vectors(input string path);
    int file;
    int value;
    int pixels;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open vector file %s", path);
    if ($fscanf(file, "%d", frame_count) != 1) $fatal(1, "bad vector header in %s", path);
    for (int f = 0; f < frame_count; f++) begin
      int header[7];
      for (int field = 0; field < 7; field++) begin
        if ($fscanf(file, "%d", header[field]) != 1) $fatal(1, "bad frame header %0d", f);
      end
      frame_width.push_back(header[0]);
      frame_height.push_back(header[1]);
      frame_bayer.push_back(header[2]);
      frame_ratio.push_back(header[3]);
      frame_t1.push_back(header[4]);
      frame_t2.push_back(header[5]);
      frame_de.push_back(header[6]);
      frame_base.push_back(sample.size());
      pixels = header[0] * header[1];
      for (int index = 0; index < pixels; index++) begin
        if ($fscanf(file, "%h", value) != 1) $fatal(1, "short sample data in frame %0d", f);
        sample.push_back(value);
      end
      for (int index = 0; index < pixels; index++) begin
        if ($fscanf(file, "%h", value) != 1) $fatal(1, "short expected data in frame %0d", f);
        expected.push_back(value);
      end
    end
    $fclose(file);
  endtask

  // Randomize output backpressure
  always @(posedge clk) begin
    pix_out.ready <= ($urandom_range(99) >= backpressure_percent);
  end

  // Compare every output pair with the model
  always @(posedge clk) begin
    if (!rst && pix_out.valid && pix_out.ready) begin
      if (discard) begin
        // pairs of an aborted frame until the abort takes effect
      end else if (!checking) begin
        $error("output pair while no frame is expected");
        errors++;
      end else begin
        int   pairs_per_row;
        int   row;
        int   pair;
        int   base;
        logic expect_sof;
        logic expect_eol;
        pairs_per_row = frame_width[current] / 2;
        row = out_index / pairs_per_row;
        pair = out_index % pairs_per_row;
        base = frame_base[current] + row * frame_width[current] + 2 * pair;
        expect_sof = (out_index == 0);
        expect_eol = (pair == pairs_per_row - 1);
        if (row >= frame_height[current]) begin
          $error("frame %0d: extra output pair %0d", current, out_index);
          errors++;
        end else begin
          for (int lane = 0; lane < 2; lane++) begin
            logic [PIX_W-1:0] got_sample;
            logic [PIX_W-1:0] got_green;
            got_sample = pix_out.data[lane][PIX_W-1:0];
            got_green  = pix_out.data[lane][2*PIX_W-1:PIX_W];
            if (got_sample !== PIX_W'(sample[base+lane]) ||
                got_green !== PIX_W'(expected[base+lane])) begin
              if (errors < MAX_ERRORS) begin
                $error("frame %0d row %0d column %0d: got sample %0d green %0d, expected %0d %0d",
                       current, row, 2 * pair + lane, got_sample, got_green, sample[base+lane],
                       expected[base+lane]);
              end
              errors++;
            end
          end
          if (pix_out.sof !== expect_sof || pix_out.eol !== expect_eol) begin
            $error("frame %0d pair %0d: sof %b eol %b, expected %b %b", current, out_index,
                   pix_out.sof, pix_out.eol, expect_sof, expect_eol);
            errors++;
          end
        end
        out_index++;
        pairs_checked++;
      end
      case_hits[u_dut.result_case]++;
    end
  end

  // Nothing is accepted in reset
  always @(posedge clk) begin
    if (rst && pix_in.ready) begin
      $error("in.ready high in reset");
      errors++;
    end
    if (!rst) begin
      corrected_total += int'(fault.corrected);
      if (fault.fault[FLT_ECC_DATA]) fault_total++;
    end
  end

  task automatic wait_idle();
    int waited;
    waited = 0;
    @(posedge clk);
    while (!frame.idle) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic set_frame(input int f);
    geom.width <= WIDTH_W'(frame_width[f]);
    geom.height <= HEIGHT_W'(frame_height[f]);
    geom.bayer <= bayer_e'(frame_bayer[f]);
    cfg.ratio <= 12'(frame_ratio[f]);
    cfg.t1 <= 20'(frame_t1[f]);
    cfg.t2 <= 20'(frame_t2[f]);
    cfg.de <= 20'(frame_de[f]);
    @(posedge clk);
  endtask

  // Drive the pairs of a frame, stopping early when asked
  task automatic drive_frame(input int f, input int stop_after);
    int pairs_per_row;
    int total;
    pairs_per_row = frame_width[f] / 2;
    total = pairs_per_row * frame_height[f];
    for (int index = 0; index < total; index++) begin
      int row;
      int pair;
      int base;
      if (stop_after >= 0 && index == stop_after) break;
      while ($urandom_range(
          99
      ) < stall_percent) begin
        pix_in.valid <= 1'b0;
        @(posedge clk);
      end
      row  = index / pairs_per_row;
      pair = index % pairs_per_row;
      base = frame_base[f] + row * frame_width[f] + 2 * pair;
      pix_in.valid <= 1'b1;
      pix_in.sof <= (index == 0);
      pix_in.eol <= (pair == pairs_per_row - 1);
      pix_in.data[0] <= PIX_W'(sample[base]);
      pix_in.data[1] <= PIX_W'(sample[base+1]);
      @(posedge clk);
      while (!pix_in.ready) @(posedge clk);
    end
    pix_in.valid <= 1'b0;
    pix_in.sof   <= 1'b0;
    pix_in.eol   <= 1'b0;
  endtask

  // Send pairs without sof while idle, which the unit must drop
  task automatic drive_strays(input int count);
    for (int index = 0; index < count; index++) begin
      pix_in.valid <= 1'b1;
      pix_in.sof <= 1'b0;
      pix_in.eol <= (index == count - 1);
      pix_in.data[0] <= PIX_W'($urandom);
      pix_in.data[1] <= PIX_W'($urandom);
      @(posedge clk);
      while (!pix_in.ready) @(posedge clk);
    end
    pix_in.valid <= 1'b0;
    pix_in.eol   <= 1'b0;
    $display("sent %0d pairs without a start of frame", count);
  endtask

  task automatic run_frame(input int f);
    int total;
    longint start;
    total = frame_width[f] * frame_height[f] / 2;
    wait_idle();
    set_frame(f);
    current = f;
    out_index = 0;
    checking = 1'b1;
    start = cycle;
    drive_frame(f, -1);
    wait_idle();
    checking = 1'b0;
    if (out_index != total) begin
      $error("frame %0d: %0d output pairs, expected %0d", f, out_index, total);
      errors++;
    end
    $display("frame %0d: %0dx%0d phase %0d, %0d pairs in %0d cycles, %0d errors so far", f,
             frame_width[f], frame_height[f], frame_bayer[f], out_index, cycle - start, errors);

    // Without stalls a row takes W/2 + 2 cycles and the tail three more rows
    if (stall_percent == 0 && backpressure_percent == 0) begin
      longint budget;
      budget = longint'(frame_width[f] / 2 + 2) * (frame_height[f] + 3) + PIPE_SLACK;
      if (cycle - start > budget) begin
        $error("frame %0d: %0d cycles, more than the %0d of full rate", f, cycle - start, budget);
        errors++;
      end
    end
  endtask

  // Abort a frame halfway with a reset, then restart at once
  task automatic reset_in_frame(input int f);
    int total;
    total = frame_width[f] * frame_height[f] / 2;
    wait_idle();
    set_frame(f);
    current   = f;
    out_index = 0;
    checking  = 1'b1;
    drive_frame(f, total / 2 + 7);
    checking = 1'b0;
    discard  = 1'b1;
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    discard = 1'b0;
    $display("frame %0d: reset after %0d input pairs, restarting in the first cycle", f,
             total / 2 + 7);
    current   = f;
    out_index = 0;
    checking  = 1'b1;
    drive_frame(f, -1);
    wait_idle();
    checking = 1'b0;
    if (out_index != total) begin
      $error("frame %0d after reset: %0d output pairs, expected %0d", f, out_index, total);
      errors++;
    end
    $display("frame %0d: clean after reset, %0d errors so far", f, errors);
  endtask

  // Flush a frame in mid-flight, then run it cleanly
  task automatic flush_in_frame(input int f);
    int total;
    total = frame_width[f] * frame_height[f] / 2;
    wait_idle();
    set_frame(f);
    current   = f;
    out_index = 0;
    checking  = 1'b1;
    drive_frame(f, total * 2 / 3);
    checking = 1'b0;
    discard  = 1'b1;
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
    @(posedge clk);
    discard = 1'b0;
    if (pix_out.valid) begin
      $error("output valid after flush");
      errors++;
    end
    if (!frame.idle) begin
      $error("unit not idle after flush");
      errors++;
    end
    $display("frame %0d: flushed after %0d input pairs", f, total * 2 / 3);
    run_frame(f);
  endtask

  // Flip one or two bits of a stored word in mid-frame, by forcing the line
  // buffer's mask or through the request port
  task automatic error_frame(input int f, input bit two_bits, input bit by_request = 1'b0);
    int total;
    int corrected_before;
    int faults_before;
    int bit_index;
    int after;
    total = frame_width[f] * frame_height[f] / 2;
    bit_index = $urandom_range(MAX_INJ_BIT);
    after = $urandom_range(total / 2);
    u_injection.restart();
    wait_idle();
    set_frame(f);
    current = f;
    out_index = 0;
    checking = !two_bits;
    discard = two_bits;
    corrected_before = corrected_total;
    faults_before = fault_total;
    fork
      drive_frame(f, -1);
      if (by_request) begin
        repeat (after) @(posedge clk iff (pix_in.valid && pix_in.ready));
        @(negedge clk);
        u_injection.arm(INJ_GREEN_ROW, bit_index, two_bits);
      end else begin
        // Corrupt one written codeword through the line buffer's own mask
        wait (u_dut.live_row == 8);
        do @(negedge clk); while (!u_dut.take);
        if (two_bits) force u_dut.u_linebuf.inject = 36'h30;
        else force u_dut.u_linebuf.inject = 36'h10;
        @(posedge clk);
        #1 release u_dut.u_linebuf.inject;
      end
    join
    wait_idle();
    checking = 1'b0;
    discard  = 1'b0;
    $display("frame %0d: %0d-bit errors injected, %0d corrected, %0d double-bit faults", f,
             two_bits ? 2 : 1, corrected_total - corrected_before, fault_total - faults_before);
    if (by_request) begin
      $display("frame %0d: requested flip of bit %0d after %0d pairs, %0d reports", f, bit_index,
               after, u_injection.reports);
      u_injection.check($sformatf("frame %0d", f), 1);
    end
    if (two_bits) begin
      if (fault_total == faults_before) begin
        $error("frame %0d: no fault for a double-bit error", f);
        errors++;
      end
      frame.flush <= 1'b1;
      @(posedge clk);
      frame.flush <= 1'b0;
      run_frame(f);
    end else begin
      if (corrected_total == corrected_before) begin
        $error("frame %0d: no correction counted", f);
        errors++;
      end
      if (fault_total != faults_before) begin
        $error("frame %0d: fault for single-bit errors", f);
        errors++;
      end
      if (out_index != total) begin
        $error("frame %0d: %0d output pairs, expected %0d", f, out_index, total);
        errors++;
      end
    end
  endtask

  initial begin
    string path;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("backpressure=%d", backpressure_percent)) backpressure_percent = 0;
    if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = -1;
    if (!$value$plusargs("flush_frame=%d", flush_frame)) flush_frame = -1;
    if (!$value$plusargs("single_frame=%d", single_frame)) single_frame = -1;
    if (!$value$plusargs("stray_frame=%d", stray_frame)) stray_frame = -1;
    if (!$value$plusargs("double_frame=%d", double_frame)) double_frame = -1;
    if (!$value$plusargs("inject_frame=%d", inject_frame)) inject_frame = -1;
    $display("green test, seed %0d, vectors %s, stall %0d%%, backpressure %0d%%", seed, path,
             stall_percent, backpressure_percent);

    cycle = 0;
    errors = 0;
    checking = 1'b0;
    discard = 1'b0;
    pix_in.valid = 1'b0;
    pix_in.sof = 1'b0;
    pix_in.eol = 1'b0;
    pix_in.data = '0;
    u_injection.clear();
    frame.flush = 1'b0;
    geom = '0;
    cfg = '0;
    rst = 1'b1;
    load_vectors(path);
    $display("loaded %0d frames", frame_count);
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    for (int f = 0; f < frame_count; f++) begin
      if (f == stray_frame) begin
        wait_idle();
        drive_strays(5);
      end
      if (f == reset_frame) reset_in_frame(f);
      else if (f == flush_frame) flush_in_frame(f);
      else if (f == single_frame) error_frame(f, 1'b0);
      else if (f == double_frame) error_frame(f, 1'b1);
      else if (f == inject_frame) begin
        error_frame(f, 1'b0, 1'b1);
        error_frame(f, 1'b1, 1'b1);
      end else run_frame(f);
    end

    $display("cases hit: one-sided horizontal %0d, one-sided vertical %0d,", case_hits[1],
             case_hits[2]);
    $display("  two-sided horizontal %0d, two-sided vertical %0d, blend %0d", case_hits[3],
             case_hits[4], case_hits[5]);
    $display("corrected %0d, double-bit faults %0d", corrected_total, fault_total);
    for (int index = 1; index <= CASES; index++) begin
      if (case_hits[index] == 0) begin
        $error("case %0d never hit", index);
        errors++;
      end
    end
    if (fault_total != 0 && double_frame < 0 && inject_frame < 0) begin
      $error("unexpected double-bit faults");
      errors++;
    end
    errors += u_injection.errors;
    $display("%0d pairs checked, %0d errors", pairs_checked, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
