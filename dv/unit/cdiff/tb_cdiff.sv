// Colour-difference unit testbench

module tb_cdiff;
  import klt_pkg::*;

  localparam int unsigned IN_BITS = 2 * CD_P1_PIX_W;
  localparam int unsigned OUT_BITS = 6 * PIX_W;
  localparam int unsigned FRAME_GAP = 40;
  localparam int unsigned MAX_INJ_BIT = 18;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  cdiff_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame_if ();
  klt_pix_if #(.LANE_W(CD_P1_PIX_W)) in_if ();
  klt_pix_if #(.LANE_W(3 * PIX_W)) out_if ();
  klt_fault_if fault_if ();

  klt_cdiff u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame_if),
      .in      (in_if),
      .out     (out_if),
      .fault   (fault_if),
      .inj     (inj),
      .inj_done(inj_done)
  );

  klt_tb_injection u_injection (
      .clk    (clk),
      .rst    (rst),
      .done   (inj_done),
      .request(inj)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run options
  string vectors;
  int seed;
  int in_gap;
  int out_stall;
  int reset_mid;
  int flush_mid;
  int inject_mid;
  int request_mid;
  int need_cover;
  int watchdog_limit;

  // Load frames from the vector file
  int frames;
  int frame_width[$];
  int frame_height[$];
  int frame_bayer[$];
  cdiff_cfg_t frame_cfg[$];
  int frame_base[$];
  logic [IN_BITS-1:0] stimulus[$];
  logic [OUT_BITS-1:0] expected[$];

  task automatic load_vectors();
    int fd;
    int count;
    int value[7];
    logic [IN_BITS-1:0] word_in;
    logic [OUT_BITS-1:0] word_out;
    int pairs;

    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "cannot open vectors %s", vectors);
    if ($fscanf(fd, "%h", frames) != 1) $fatal(1, "bad vector header in %s", vectors);
    for (int frame = 0; frame < frames; frame++) begin
      for (int field = 0; field < 7; field++) begin
        if ($fscanf(fd, "%h", value[field]) != 1) $fatal(1, "bad frame header %0d", frame);
      end
      frame_width.push_back(value[0]);
      frame_height.push_back(value[1]);
      frame_bayer.push_back(value[2]);
      frame_cfg.push_back('{ratio: value[3], t1: value[4], t2: value[5], de: value[6]});
      frame_base.push_back(stimulus.size());
      pairs = value[0] / 2 * value[1];
      for (int index = 0; index < pairs; index++) begin
        count = $fscanf(fd, "%h", word_in);
        if (count != 1) $fatal(1, "short stimulus in frame %0d", frame);
        stimulus.push_back(word_in);
      end
      for (int index = 0; index < pairs; index++) begin
        count = $fscanf(fd, "%h", word_out);
        if (count != 1) $fatal(1, "short expected data in frame %0d", frame);
        expected.push_back(word_out);
      end
    end
    $fclose(fd);
    $display("loaded %0d frames, %0d pairs from %s", frames, stimulus.size(), vectors);
  endtask

  // Count and report a failure
  int errors;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Stop a hung run
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  // Stall the output at random
  always @(posedge clk) begin
    out_if.ready <= ($urandom_range(99) >= out_stall);
  end

  // Check every output pair
  int out_frame;
  int out_index;
  int out_pairs;
  int mismatches;
  int total_pairs;
  bit checking;
  bit discarding;
  longint first_in_cycle;
  longint last_out_cycle;

  always @(posedge clk) begin
    int width;
    int pairs;
    int position;
    if (out_if.valid && out_if.ready) begin
      if (discarding) begin
        out_index++;
      end else if (!checking) begin
        fail($sformatf("output pair while no frame is expected"));
      end else begin
        width = frame_width[out_frame];
        pairs = width / 2 * frame_height[out_frame];
        position = frame_base[out_frame] + out_index;
        if (out_if.sof != (out_index == 0)) fail($sformatf("sof wrong at pair %0d", out_index));
        if (out_if.eol != ((out_index % (width / 2)) == width / 2 - 1)) begin
          fail($sformatf("eol wrong at pair %0d", out_index));
        end
        if (out_if.data !== expected[position]) begin
          mismatches++;
          if (mismatches <= 10) begin
            fail($sformatf(
                 "frame %0d row %0d pair %0d: got %h expected %h",
                 out_frame,
                 out_index / (width / 2),
                 out_index % (width / 2),
                 out_if.data,
                 expected[position]
                 ));
          end
        end
        cover_output(out_frame, out_index);
        out_index++;
        total_pairs++;
        last_out_cycle = cycle;
        if (out_index > pairs)
          fail($sformatf("more than %0d pairs in frame %0d", pairs, out_frame));
      end
    end
  end

  // Count cases and classes
  int pass1_hits[2][6];
  int pass2_hits[2][2][6];
  int phase_hits[4];
  int edge_hits[4];
  logic [5:0] pass2_cases[$];

  always @(posedge clk) begin
    if (rst || frame_if.flush) begin
      pass2_cases.delete();
    end else if (u_dut.en) begin
      if (u_dut.u_pass1.est_valid && !u_dut.u_pass1.e_gen) begin
        pass1_hits[u_dut.u_pass1.e_red][u_dut.u_pass1.est_case]++;
      end
      if (u_dut.u_pass2.red_valid) begin
        pass2_cases.push_back({u_dut.u_pass2.red_case, u_dut.u_pass2.blue_case});
      end
    end
  end

  function automatic void cover_output(int frame, int index);
    int width;
    int row;
    int pair;
    logic [5:0] cases;
    logic gr_row;
    width = frame_width[frame] / 2;
    row   = index / width;
    pair  = index % width;
    if (row == 0) edge_hits[0]++;
    if (row == frame_height[frame] - 1) edge_hits[1]++;
    if (pair == 0) edge_hits[2]++;
    if (pair == width - 1) edge_hits[3]++;
    if (pass2_cases.size() == 0) begin
      fail($sformatf("no pass-2 case for output pair %0d", index));
      return;
    end
    cases = pass2_cases.pop_front();
    gr_row = cfa_at(bayer_e'(frame_bayer[frame]), row[0], 1'b0) == CFA_R ||
        cfa_at(bayer_e'(frame_bayer[frame]), row[0], 1'b1) == CFA_R;
    pass2_hits[0][gr_row?0 : 1][cases[5:3]]++;
    pass2_hits[1][gr_row?0 : 1][cases[2:0]]++;
  endfunction

  // Accept faults only where injected
  int corrected_count;
  int fault_count;
  bit fault_expected;

  always @(posedge clk) begin
    if (!rst) begin
      corrected_count += fault_if.corrected;
      if (fault_if.fault != '0) begin
        fault_count++;
        if (!fault_expected || fault_if.fault != FAULT_W'(1 << FLT_ECC_DATA)) begin
          fail($sformatf("unexpected fault %h", fault_if.fault));
        end
      end
    end
  end

  // Drive one frame, stopping early after stop_after pairs
  task automatic drive_frame(int frame, int stop_after);
    int width;
    int pairs;
    width = frame_width[frame] / 2;
    pairs = width * frame_height[frame];
    for (int index = 0; index < pairs && index < stop_after; index++) begin
      while ($urandom_range(
          99
      ) < in_gap) begin
        in_if.valid <= 1'b0;
        @(posedge clk);
      end
      in_if.valid <= 1'b1;
      in_if.sof   <= index == 0;
      in_if.eol   <= (index % width) == width - 1;
      in_if.data  <= stimulus[frame_base[frame]+index];
      @(posedge clk);
      while (!in_if.ready) @(posedge clk);
      if (index == 0) first_in_cycle = cycle;
    end
    in_if.valid <= 1'b0;
  endtask

  task automatic configure(int frame);
    geom.width  <= WIDTH_W'(frame_width[frame]);
    geom.height <= HEIGHT_W'(frame_height[frame]);
    geom.bayer  <= bayer_e'(frame_bayer[frame]);
    cfg         <= frame_cfg[frame];
    phase_hits[frame_bayer[frame]]++;
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (!frame_if.idle) begin
      @(posedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "unit never returned to idle");
    end
  endtask

  // Run one frame to the end and check its pair count
  task automatic run_frame(int frame, bit at_reset);
    int pairs;
    pairs = frame_width[frame] / 2 * frame_height[frame];
    if (!at_reset) begin
      wait_idle();
      configure(frame);
      @(posedge clk);
    end
    out_frame = frame;
    out_index = 0;
    checking  = 1'b1;
    drive_frame(frame, pairs);
    while (out_index < pairs) @(posedge clk);
    @(posedge clk);
    checking = 1'b0;
    wait_idle();
    $display("frame %0d: %0dx%0d phase %0d, %0d pairs, %0d cycles from first input to last output",
             frame, frame_width[frame], frame_height[frame], frame_bayer[frame], out_index,
             last_out_cycle - first_in_cycle);
  endtask

  // Start a frame and cut it off after half its pairs
  task automatic cut_frame(int frame, string how);
    int pairs;
    pairs = frame_width[frame] / 2 * frame_height[frame];
    wait_idle();
    configure(frame);
    @(posedge clk);
    out_frame = frame;
    out_index = 0;
    checking  = 1'b1;
    drive_frame(frame, pairs / 2);
    repeat (7) @(posedge clk);
    checking   = 1'b0;
    discarding = 1'b1;
    if (how == "reset") begin
      rst <= 1'b1;
      repeat (3) begin
        @(posedge clk);
        if (in_if.ready || out_if.valid) fail($sformatf("port active in reset"));
      end
      $display("reset in mid-frame after %0d output pairs", out_index);
    end else begin
      frame_if.flush <= 1'b1;
      @(posedge clk);
      frame_if.flush <= 1'b0;
      @(posedge clk);
      if (!frame_if.idle) fail($sformatf("not idle after flush"));
      $display("flush in mid-frame after %0d output pairs", out_index);
    end
    discarding = 1'b0;
  endtask

  // Flip bits of one line-buffer write in mid-frame, by forcing the pass-1
  // mask or, for store 1 or 2, through the request port
  logic [IN_BITS+7:0] inject_mask;

  task automatic inject_frame(int frame, int flips, int store = 0);
    int pairs;
    int bit_index;
    int after;
    pairs = frame_width[frame] / 2 * frame_height[frame];
    bit_index = $urandom_range(MAX_INJ_BIT);
    after = $urandom_range(pairs / 2);
    corrected_count = 0;
    fault_count = 0;
    u_injection.restart();
    wait_idle();
    configure(frame);
    @(posedge clk);
    out_frame = frame;
    out_index = 0;
    checking = flips == 1;
    discarding = flips == 2;
    fault_expected = flips == 2;
    fork
      drive_frame(frame, pairs);
      if (store != 0) begin
        repeat (after) @(posedge clk iff (in_if.valid && in_if.ready));
        @(negedge clk);
        u_injection.arm((store == 1) ? INJ_CDIFF1_ROW : INJ_CDIFF2_ROW, bit_index, flips == 2);
      end else begin
        while (!(u_dut.slot_word && u_dut.en && !u_dut.slot_gen1 && u_dut.row == 2)) @(negedge clk);
        inject_mask = (flips == 1) ? 64'h1 << 5 : 64'h3 << 9;
        force u_dut.u_linebuf1.inject = inject_mask;
        @(negedge clk);
        release u_dut.u_linebuf1.inject;
      end
    join
    if (flips == 1) begin
      while (out_index < pairs) @(posedge clk);
      @(posedge clk);
      if (corrected_count == 0) fail($sformatf("single-bit error not corrected and counted"));
      $display("single-bit error: %0d corrections counted, frame exact", corrected_count);
    end else begin
      repeat (pairs * 2) @(posedge clk);
      if (fault_count == 0) fail($sformatf("double-bit error not reported"));
      $display("double-bit error: %0d fault pulses", fault_count);
      frame_if.flush <= 1'b1;
      @(posedge clk);
      frame_if.flush <= 1'b0;
      @(posedge clk);
    end
    if (store != 0) begin
      $display("store %0d: requested flip of bit %0d after %0d pairs, %0d reports", store,
               bit_index, after, u_injection.reports);
      u_injection.check($sformatf("store %0d", store), 1);
    end
    checking = 1'b0;
    discarding = 1'b0;
    fault_expected = 1'b0;
  endtask

  function automatic int report_cover();
    int missing;
    string plane[2] = '{"R-G", "B-G"};
    string site[2] = '{"Gr", "Gb"};
    missing = 0;
    for (int colour = 0; colour < 2; colour++) begin
      for (int index = 1; index <= 5; index++) begin
        $display("cover pass1 %s case %0d: %0d", colour ? "B-G at R" : "R-G at B", index,
                 pass1_hits[colour][index]);
        if (pass1_hits[colour][index] == 0) missing++;
      end
    end
    for (int which = 0; which < 2; which++) begin
      for (int row = 0; row < 2; row++) begin
        for (int index = 1; index <= 5; index++) begin
          $display("cover pass2 %s at %s case %0d: %0d", plane[which], site[row], index,
                   pass2_hits[which][row][index]);
          if (pass2_hits[which][row][index] == 0) missing++;
        end
      end
    end
    for (int index = 0; index < 4; index++) begin
      $display("cover phase %0d: %0d frames", index, phase_hits[index]);
      if (phase_hits[index] == 0) missing++;
    end
    $display("cover edges top %0d bottom %0d left %0d right %0d", edge_hits[0], edge_hits[1],
             edge_hits[2], edge_hits[3]);
    for (int index = 0; index < 4; index++) if (edge_hits[index] == 0) missing++;
    return missing;
  endfunction

  initial begin
    int missing;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/cdiff/directed.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("reset_mid=%d", reset_mid)) reset_mid = 0;
    if (!$value$plusargs("flush_mid=%d", flush_mid)) flush_mid = 0;
    if (!$value$plusargs("inject=%d", inject_mid)) inject_mid = 0;
    if (!$value$plusargs("request=%d", request_mid)) request_mid = 0;
    if (!$value$plusargs("cover=%d", need_cover)) need_cover = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 3000000;
    void'($urandom(seed));
    $display("seed %0d, input gaps %0d%%, output stalls %0d%%", seed, in_gap, out_stall);

    cycle = 0;
    rst = 1'b1;
    in_if.valid = 1'b0;
    in_if.sof = 1'b0;
    in_if.eol = 1'b0;
    in_if.data = '0;
    frame_if.flush = 1'b0;
    checking = 1'b0;
    discarding = 1'b0;
    fault_expected = 1'b0;
    u_injection.clear();
    geom = '0;
    cfg  = '0;
    load_vectors();
    repeat (5) @(posedge clk);

    // Present the first pair in the first cycle after reset
    configure(0);
    @(posedge clk);
    rst <= 1'b0;
    run_frame(0, 1'b1);

    for (int frame = 1; frame < frames; frame++) begin
      if (frame == 1 && reset_mid != 0) begin
        cut_frame(frame, "reset");
        rst <= 1'b0;
        run_frame(frame, 1'b1);
        continue;
      end
      if (frame == 1 && flush_mid != 0) cut_frame(frame, "flush");
      if (frame == 1 && inject_mid != 0) begin
        inject_frame(frame, 1);
        inject_frame(frame, 2);
      end
      if (frame == 1 && request_mid != 0) begin
        for (int store = 1; store <= 2; store++) begin
          inject_frame(frame, 1, store);
          inject_frame(frame, 2, store);
        end
      end
      run_frame(frame, 1'b0);
      repeat ($urandom_range(FRAME_GAP)) @(posedge clk);
    end

    missing = report_cover();
    $display("%0d pairs checked, %0d mismatches, %0d cycles", total_pairs, mismatches, cycle);
    if (mismatches != 0) fail($sformatf("%0d mismatching pairs", mismatches));
    if (need_cover != 0 && missing != 0) fail($sformatf("%0d cover points never hit", missing));
    errors += u_injection.errors;
    if (mismatches == 0 && !(need_cover != 0 && missing != 0) && errors == 0) $display("PASS");
    $finish;
  end

endmodule
