// Input checker testbench

module tb_ingress;
  import klt_pkg::*;

  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned GAP = 16;

  typedef enum int {
    GOOD,
    SHORT_BEAT,
    SHORT_PIXEL,
    LONG_LINE,
    EARLY_SOF,
    NO_SOF,
    EOL_MISSING,
    ODD_LONG,
    TAIL
  } frame_kind_e;

  typedef enum int {
    M_WAIT,
    M_FRAME,
    M_DROP
  } model_state_e;

  typedef enum int {
    HDR_GOOD,
    HDR_INDEX,
    HDR_SWITCH,
    HDR_EARLY_SOF,
    HDR_SOF_ORDER,
    HDR_SECOND_SOF,
    HDR_NO_SOF,
    HDR_AFTER_END,
    HDR_QUAD_SWAP,
    HDR_SHORT_THEN_SOF
  } hdr_kind_e;

  typedef struct packed {
    logic sof;
    logic eol;
    logic ends;
    logic [EXP_W-1:0] exposure;
    logic [1:0][RAW_W-1:0] data;
  } expect_t;

  typedef struct packed {
    logic model;
    logic sof;
    logic eol;
    logic half;
    logic [EXP_W-1:0] exposure;
    logic [1:0][RAW_W-1:0] data;
  } sent_t;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  ingress_cfg_t cfg;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [3:0] s_axis_tkeep;
  logic [0:0] s_axis_tuser;
  logic s_axis_tlast;
  logic [1:0] s_axis_tdest;

  klt_seq_if seq ();
  klt_frame_if frame ();
  klt_exp_if out ();
  klt_fault_if fault ();
  inj_req_t inj;
  logic inj_done;

  klt_ingress u_dut (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .cfg          (cfg),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .seq          (seq),
      .frame        (frame),
      .out          (out),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  // Reference of the gate and the checks
  int width;
  int height;
  int beats;
  expect_t expected[$];
  sent_t sent[$];
  sent_t staged;
  bit staged_valid;
  model_state_e model_state;
  logic model_gate;
  logic model_overflowed;
  int model_pixels;
  int model_last;
  int model_exposure;
  bit model_started[MAX_EXPOSURES];
  int model_lines[MAX_EXPOSURES];
  int model_words[MAX_EXPOSURES-1][2];
  int model_freed;
  int model_limit_hits;
  int exposures;
  int want_malformed;
  int want_end;
  int want_start;
  int seen_malformed;
  int seen_abort;
  int seen_end;
  int seen_start;
  int seen_overflow;
  int seen_ecc;
  int seen_corrected;
  int seen_pairs;
  int errors;
  int cycles;
  int seed;
  int ready_percent;
  int gap_percent;
  bit grant_enable;
  bit compare_enable;

  // Reference of the test frame window
  bit window;
  bit test_over;
  bit test_model_due;
  bit test_end_auto;
  bit test_written;
  bit test_pair_latched;
  int window_ends;
  bit check_timing;
  bit check_dropped;
  bit start_test_with_sof;
  int test_pushes;
  int last_push_cycle;
  int test_start_cycle;
  int waiting_cycle;
  int held_peak;
  int seen_inj_done;
  longint want_dropped;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("expected %0d, state %0d, head %b sof %b, waiting %b", expected.size(), u_dut.state,
               u_dut.head_valid, u_dut.head.sof, seq.sof_waiting);
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // Forget beats that never reached the output
  function automatic void model_discard();
    foreach (expected[index]) begin
      want_start -= expected[index].sof;
      want_end -= expected[index].ends;
    end
    expected.delete();
    model_state = M_WAIT;
  endfunction

  function automatic void model_reset();
    model_discard();
    model_gate = 1'b0;
    model_overflowed = 1'b0;
    model_pixels = 0;
    model_last = 0;
    foreach (model_lines[index]) model_lines[index] = 0;
  endfunction

  // Pool size of the stagger store
  function automatic int pool_words(int last);
    return (last == 1) ? 32768 : 16384;
  endfunction

  // Apply the checker rules to one buffered beat
  function automatic void model_check(logic sof, logic eol, logic half, int exposure,
                                      logic [1:0][RAW_W-1:0] data);
    int pixels_before;
    int lines_before;
    int pixels_next;
    bit start;
    bit bad;
    expect_t beat;
    start = sof && exposure == 0;
    if (model_state == M_FRAME && start) begin
      want_malformed++;
      model_state = M_WAIT;
    end
    if (model_state == M_DROP && start) model_state = M_WAIT;
    if (model_state == M_DROP || (model_state == M_WAIT && !start)) return;

    // Begin a frame with the committed exposure count
    if (start) begin
      model_last   = (exposures == 0) ? 0 : exposures - 1;
      model_pixels = 0;
      foreach (model_started[index]) model_started[index] = (index == 0);
      foreach (model_lines[index]) model_lines[index] = 0;
      foreach (model_words[index, parity]) model_words[index][parity] = 0;
      model_freed = 0;
    end

    // Line rules, on the one pixel count that every exposure shares
    pixels_before = model_pixels;
    pixels_next = pixels_before + (half ? 1 : 2);
    bad = (pixels_before >= width) || half || (eol && pixels_next != width);
    lines_before = (exposure < MAX_EXPOSURES) ? model_lines[exposure] : 0;

    // Exposure rules of the interface specification
    if (!start) begin
      if (exposure > model_last) bad = 1'b1;
      else if (pixels_before != 0 && exposure != model_exposure) bad = 1'b1;
      else if (sof && (model_started[exposure] || !model_started[exposure-1])) bad = 1'b1;
      else if (!sof && (!model_started[exposure] || lines_before == height)) bad = 1'b1;
      else if (exposure < model_last) begin
        if (model_words[exposure][lines_before%2] >= pool_words(model_last) + model_freed) begin
          bad = 1'b1;
        end
      end else if (model_last > 0 && pixels_before == 0) begin
        for (int index = 0; index < model_last; index++) begin
          if (model_lines[index] < 2 * (lines_before / 2) + 2) bad = 1'b1;
        end
      end
    end
    if (bad) begin
      want_malformed++;
      model_state = M_DROP;
      return;
    end

    // Count the pool words and the odd-row words of the last exposure
    if (exposure < model_last) begin
      if (model_words[exposure][lines_before%2] == pool_words(model_last) + model_freed - 1) begin
        model_limit_hits++;
      end
      model_words[exposure][lines_before%2]++;
    end else if (model_last > 0 && lines_before % 2 == 1) begin
      model_freed++;
    end
    if (sof) model_started[exposure] = 1'b1;
    model_exposure = exposure;

    beat.sof = sof;
    beat.eol = eol;
    beat.ends = eol && exposure == model_last && (lines_before + 1 == height);
    beat.exposure = EXP_W'(exposure);
    beat.data = data;
    expected.push_back(beat);
    if (start) want_start++;
    if (eol) begin
      model_pixels = 0;
      model_lines[exposure] = lines_before + 1;
      if (beat.ends) begin
        want_end++;
        model_state = M_WAIT;
      end else begin
        model_state = M_FRAME;
      end
    end else begin
      model_pixels = pixels_next;
      model_state  = M_FRAME;
    end
  endfunction

  function automatic void model_input(logic sof, logic eol, logic half, int exposure,
                                      logic [1:0][RAW_W-1:0] data);
    bit start;
    start = sof && exposure == 0;
    if (!model_gate) begin
      if (start && seq.run && !model_overflowed) begin
        model_gate = 1'b1;
        model_check(sof, eol, half, exposure, data);
      end
    end else if (start && !seq.run) begin
      model_gate = 1'b0;
    end else begin
      model_check(sof, eol, half, exposure, data);
    end
  endfunction

  // Test frame pixels straight from the formulas
  logic [RAW_W-1:0] lfsr_table[];

  function automatic logic [RAW_W-1:0] test_pixel(int x, int y);
    string phases[4] = '{"RGGB", "GRBG", "GBRG", "BGGR"};
    string bars  [8] = '{"RGB", "RG", "GB", "G", "RB", "R", "B", ""};
    case (cfg.test_pattern)
      TEST_BARS: begin
        string bar;
        byte   site;
        bar  = bars[x/(width/8)];
        site = phases[geom.bayer][2*(y%2)+x%2];
        for (int index = 0; index < bar.len(); index++) begin
          if (bar[index] == site) return 12'hFFF;
        end
        return 12'h000;
      end
      TEST_RAMP: return RAW_W'((67 * x + 131 * y) % 4096);
      TEST_LFSR: return lfsr_table[y*width+x];
      default:   return (((x >> 3) ^ (y >> 3)) & 1) ? 12'hFFF : 12'h000;
    endcase
  endfunction

  // Send line t - 2e of each exposure e in slot t, each exposure shifted right by e
  function automatic void model_test_frame();
    int count;
    logic [15:0] lfsr;
    logic [1:0][RAW_W-1:0] data;
    count = (exposures == 0) ? 1 : exposures;
    lfsr = 16'hACE1;
    lfsr_table = new[width * height];
    foreach (lfsr_table[index]) begin
      lfsr_table[index] = lfsr[RAW_W-1:0];
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 16'h0000);
    end
    for (int slot = 0; slot < height + 2 * (count - 1); slot++) begin
      for (int exposure = 0; exposure < count; exposure++) begin
        int y;
        y = slot - 2 * exposure;
        if (y < 0 || y >= height) continue;
        for (int pair = 0; pair < beats; pair++) begin
          for (int lane = 0; lane < 2; lane++) begin
            data[lane] = test_pixel((2 * pair + lane - exposure + width) % width, y);
          end
          model_check(y == 0 && pair == 0, pair == beats - 1, 1'b0, exposure, data);
        end
      end
    end
  endfunction

  // Drive one beat, with a random gap before it
  task automatic send_beat(logic sof, logic eol, logic half, bit model = 1'b1, int exposure = 0);
    logic [1:0][RAW_W-1:0] data;
    logic [3:0] junk;
    bit start_test;
    while ($urandom_range(99) < gap_percent) @(posedge clk);
    data[0] = RAW_W'($urandom);
    data[1] = half ? '0 : RAW_W'($urandom);
    junk = 4'($urandom);

    // Drive at the falling edge, so that every simulator sees one beat
    @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = {junk, half ? RAW_W'(12'hA5A) : data[1], junk, data[0]};
    s_axis_tkeep  = half ? 4'b0011 : ((junk == 4'd0) ? 4'b0111 : 4'b1111);
    s_axis_tuser  = sof;
    s_axis_tlast  = eol;
    s_axis_tdest  = 2'(exposure);
    sent.push_back('{model: model, sof: sof, eol: eol, half: half, exposure: EXP_W'(exposure),
                   data: data});
    start_test = sof && start_test_with_sof;
    if (start_test) begin
      seq.test_start = 1'b1;
      start_test_with_sof = 1'b0;
    end
    @(posedge clk);
    #1;
    s_axis_tvalid = 1'b0;
    s_axis_tuser  = 1'b0;
    s_axis_tlast  = 1'b0;
    s_axis_tdest  = '0;
    if (start_test) seq.test_start = 1'b0;
  endtask

  // Send one frame of the given kind; the fault sits on line bad_line
  task automatic send_frame(frame_kind_e kind, int bad_line = 3);
    int lines;
    int line_beats;
    lines = (kind == EARLY_SOF) ? bad_line : height;
    for (int line = 0; line < lines; line++) begin
      line_beats = beats;
      if (line == bad_line && kind == SHORT_BEAT) line_beats = beats - 1;
      if (line == bad_line && (kind == LONG_LINE || kind == ODD_LONG)) line_beats = beats + 1;
      for (int beat = 0; beat < line_beats; beat++) begin
        logic last;
        logic half;
        last = (beat == line_beats - 1);
        half = (line == bad_line && kind == SHORT_PIXEL && last) ||
            (line == bad_line && kind == ODD_LONG && beat == 9);
        if (line == bad_line && kind == EOL_MISSING && last) last = 1'b0;
        if (kind == TAIL && line < bad_line) continue;
        send_beat(line == 0 && beat == 0 && kind != NO_SOF && kind != TAIL, last, half);
      end
    end
  endtask

  // Commit an exposure count between frames
  task automatic set_exposures(int count);
    exposures = count;
    cfg.exposures = 2'(count);
  endtask

  // Send one line of one exposure, optionally one pixel short or with one
  // beat carrying another index
  task automatic send_line(int exposure, bit sof, bit short_line = 1'b0, int odd_beat = -1,
                           int odd_exposure = 0);
    for (int beat = 0; beat < beats; beat++) begin
      send_beat(sof && beat == 0, beat == beats - 1, short_line && beat == beats - 1, 1'b1,
                (beat == odd_beat) ? odd_exposure : exposure);
    end
  endtask

  // Send a staggered frame. Each longer exposure sends its line delay slots
  // ahead of the same line of the last exposure, longer lines first in a slot.
  task automatic send_hdr_frame(int count, int delay, hdr_kind_e kind = HDR_GOOD, int bad_line = 3);
    int last;
    last = count - 1;
    for (int slot = 0; slot < height + delay; slot++) begin
      if (kind == HDR_EARLY_SOF && slot == bad_line) return;
      if (kind == HDR_INDEX && slot == bad_line) send_line(count, 1'b0);
      if (kind == HDR_AFTER_END && slot == height) send_line(0, 1'b0);
      for (int order = 0; order < count; order++) begin
        int exposure;
        int line;
        bit sof;
        exposure = order;
        if (kind == HDR_QUAD_SWAP && slot == bad_line) exposure = last - order;
        line = slot - ((exposure == last) ? delay : 0);
        if (line < 0 || line >= height) continue;
        sof = (line == 0);
        if (kind == HDR_NO_SOF && exposure == last) sof = 1'b0;
        if (kind == HDR_SECOND_SOF && exposure == last && line == bad_line) sof = 1'b1;
        send_line(exposure, sof, kind == HDR_SHORT_THEN_SOF && exposure == 0 && line == bad_line,
                  (kind == HDR_SWITCH && exposure == 0 && line == bad_line) ? 5 : -1, 1);
        if (kind == HDR_SOF_ORDER && slot == 0 && exposure == 0) send_line(last, 1'b1);
      end
    end
  endtask

  // Check that a case gave the malformed frames that the specification names
  task automatic check_hdr_case(string name, int malformed_before, int malformed);
    drain();
    if (want_malformed - malformed_before != malformed) begin
      $error("%s: the model found %0d malformed frames, expected %0d", name,
             want_malformed - malformed_before, malformed);
      errors++;
    end
    check_counts(name);
  endtask

  // Send a frame with one malformation, then a good frame
  task automatic send_hdr_case(string name, int count, int delay, hdr_kind_e kind, int bad_line);
    int malformed_before;
    malformed_before = want_malformed;
    send_hdr_frame(count, delay, kind, bad_line);
    send_hdr_frame(count, (count == 1) ? 0 : 2);
    check_hdr_case(name, malformed_before, 1);
  endtask

  // Send a frame with a given offset and check its verdict and the store limit
  task automatic send_hdr_offset(int count, int delay, int malformed);
    string name;
    int malformed_before;
    int hits_before;
    name = $sformatf("E = %0d at %0d lines ahead, %0dx%0d", count, delay, width, height);
    $display("%s", name);
    malformed_before = want_malformed;
    hits_before = model_limit_hits;
    send_hdr_frame(count, delay);
    check_hdr_case(name, malformed_before, malformed);
    $display("%s: store limit reached %0d times", name, model_limit_hits - hits_before);
  endtask

  // Wait until every expected beat has left and the unit is quiet
  task automatic drain(int quiet = 40);
    int still;
    still = 0;
    while (still < quiet) begin
      @(posedge clk);
      if (expected.size() == 0 && !out.valid) still++;
      else still = 0;
    end
  endtask

  task automatic check_counts(string name);
    if (seen_malformed != want_malformed || seen_abort != want_malformed) begin
      $error("%s: %0d malformed faults and %0d aborts, expected %0d", name, seen_malformed,
             seen_abort, want_malformed);
      errors++;
    end
    if (seen_end != want_end || seen_start != want_start) begin
      $error("%s: %0d frame starts and %0d ends, expected %0d and %0d", name, seen_start, seen_end,
             want_start, want_end);
      errors++;
    end
    if (seen_ecc != 0) begin
      $error("%s: %0d buffer ECC faults", name, seen_ecc);
      errors++;
    end
    $display("%s: done, %0d pairs out, %0d malformed, %0d frames, cycle %0d", name, seen_pairs,
             seen_malformed, seen_end, cycles);
  endtask

  task automatic set_geometry(int new_width, int new_height, bayer_e bayer);
    width = new_width;
    height = new_height;
    beats = new_width / 2;
    geom.width = WIDTH_W'(new_width);
    geom.height = HEIGHT_W'(new_height);
    geom.bayer = bayer;
  endtask

  task automatic pulse_test_start();
    @(posedge clk);
    seq.test_start <= 1'b1;
    @(posedge clk);
    seq.test_start <= 1'b0;
  endtask

  // Pulse test_start and change the settings in the next cycle, as the shadow
  // load at the start does
  task automatic pulse_test_start_then(int new_width, int new_height, bayer_e bayer,
                                       test_pattern_e pattern);
    @(posedge clk);
    seq.test_start <= 1'b1;
    @(posedge clk);
    seq.test_start <= 1'b0;
    width  = new_width;
    height = new_height;
    beats  = new_width / 2;
    geom.width <= WIDTH_W'(new_width);
    geom.height <= HEIGHT_W'(new_height);
    geom.bayer <= bayer;
    cfg.test_pattern <= pattern;
  endtask

  task automatic arm_injection(bit double_flip, inj_target_e target, int bit_index);
    @(posedge clk);
    inj <= '{
        arm: 1'b1,
        double_flip: double_flip,
        target: target,
        bit_index: INJ_BIT_W'(bit_index)
    };
  endtask

  task automatic pulse_restart(bit use_flush);
    @(posedge clk);
    if (use_flush) frame.flush <= 1'b1;
    else seq.restart <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
    seq.restart <= 1'b0;
    @(negedge clk);
  endtask

  // Grant waiting SOFs after a short random delay
  initial begin
    seq.grant = 1'b0;
    forever begin
      @(posedge clk);
      if (seq.sof_waiting && grant_enable && !rst) begin
        repeat ($urandom_range(4)) @(posedge clk);
        if (seq.sof_waiting && grant_enable && !rst) begin
          seq.grant <= 1'b1;
          @(posedge clk);
          seq.grant <= 1'b0;
        end
      end
    end
  end

  // End the test sequence in the pipeline a few cycles after the last beat of
  // its last frame passed, as the sequencer does when it pushes that frame's record
  initial begin
    seq.test_end = 1'b0;
    window_ends  = 0;
    forever begin
      @(posedge clk);
      if (rst || seq.test_start || seq.restart) begin
        window_ends = 0;
      end else if (seq.frame_end && window && test_end_auto) begin
        window_ends++;
        if (test_written && window_ends == (test_pair_latched ? 2 : 1)) begin
          repeat ($urandom_range(20)) @(posedge clk);
          seq.test_end <= 1'b1;
          @(posedge clk);
          seq.test_end <= 1'b0;
        end
      end
    end
  end

  task automatic pulse_test_end();
    @(posedge clk);
    seq.test_end <= 1'b1;
    @(posedge clk);
    seq.test_end <= 1'b0;
  endtask

  // Random output backpressure
  always @(posedge clk) begin
    out.ready <= ($urandom_range(99) < ready_percent);
  end

  // Compare every output pair and count events
  always @(posedge clk) begin
    if (!rst) begin
      if (out.valid && out.ready) begin
        seen_pairs++;
        if (compare_enable) begin
          if (expected.size() == 0) begin
            $error("unexpected pair %h sof %b eol %b", out.data, out.sof, out.eol);
            errors++;
          end else begin
            expect_t want;
            want = expected.pop_front();
            if (want.data != out.data || want.sof != out.sof || want.eol != out.eol ||
                want.exposure != out.exposure) begin
              $error(
                  "pair %0d: got %h sof %b eol %b exposure %0d, expected %h sof %b eol %b exposure %0d",
                  seen_pairs, out.data, out.sof, out.eol, out.exposure, want.data, want.sof,
                  want.eol, want.exposure);
              errors++;
            end
          end
        end
      end
      seen_malformed += fault.fault[FLT_MALFORMED];
      seen_overflow += fault.fault[FLT_EB_OVERFLOW];
      seen_ecc += fault.fault[FLT_ECC_DATA];
      seen_corrected += fault.corrected;
      seen_abort += seq.frame_abort;
      seen_end += seq.frame_end;
      seen_start += seq.frame_start;
      follow_input();
    end else begin
      model_reset();
      sent.delete();
      staged_valid = 1'b0;
      window = 1'b0;
      test_over = 1'b0;
      test_model_due = 1'b0;
      test_written = 1'b0;
      want_dropped = 0;
    end
  end

  // Follow the input register, one cycle behind the sensor, with this cycle's controls
  function automatic void follow_input();
    bit resume;
    if (seq.test_running !== window) begin
      $error("test_running %b, expected %b", seq.test_running, window);
      errors++;
    end
    if (check_dropped && seq.test_dropped !== want_dropped[31:0]) begin
      $error("test_dropped %0d, expected %0d", seq.test_dropped, want_dropped);
      errors++;
    end
    if (u_dut.held > held_peak) held_peak = u_dut.held;
    if (inj_done) begin
      seen_inj_done++;
      inj.arm <= 1'b0;
    end

    // The generator takes the settings of the cycle after the start
    if (test_model_due) begin
      test_model_due = 1'b0;
      test_pair_latched = cfg.test_pair;
      model_test_frame();
      if (test_pair_latched) model_test_frame();
    end

    resume = staged_valid && window && test_over && test_written && staged.sof &&
        staged.exposure == 0;
    if (staged_valid && window && !resume && want_dropped < 64'hFFFF_FFFF) want_dropped++;
    if (seq.restart || frame.flush) begin
      model_reset();
      window = 1'b0;
      test_over = 1'b0;
      test_model_due = 1'b0;
    end else if (seq.test_start) begin
      model_discard();
      model_gate = 1'b0;
      window = 1'b1;
      test_over = 1'b0;
      test_written = 1'b0;
      test_pushes = 0;
      test_start_cycle = cycles;
      waiting_cycle = 0;
      test_model_due = 1'b1;
    end else begin
      if (resume) begin
        window = 1'b0;
        test_over = 1'b0;
      end else if (seq.test_end && window) begin
        test_over = 1'b1;
      end
      if (staged_valid && !window && staged.model) begin
        model_input(staged.sof, staged.eol, staged.half, staged.exposure, staged.data);
      end
    end

    // Time the test SOF to the head
    if (check_timing && window && waiting_cycle == 0 && seq.sof_waiting) begin
      waiting_cycle = cycles - test_start_cycle;
      if (waiting_cycle != 7) begin
        $error("test SOF waiting %0d cycles after the start, expected 7", waiting_cycle);
        errors++;
      end
    end

    // Count the test beats written, and time them when the output never stalls
    if (window && !test_written && u_dut.push) begin
      if (check_timing && test_pushes == 0 && cycles - test_start_cycle != 3) begin
        $error("SOF of the test frame written %0d cycles after the start, expected 3",
               cycles - test_start_cycle);
        errors++;
      end
      if (check_timing && test_pushes != 0) begin
        int gap;
        gap = (test_pushes % beats == 0) ? GAP + 1 : 1;
        if (cycles - last_push_cycle != gap) begin
          $error("test beat %0d written %0d cycles after the previous one, expected %0d",
                 test_pushes, cycles - last_push_cycle, gap);
          errors++;
        end
      end
      last_push_cycle = cycles;
      test_pushes++;
      if (test_pushes == (test_pair_latched ? 2 : 1) * ((exposures == 0) ? 1 : exposures) *
          height * beats) begin
        test_written = 1'b1;
      end
    end

    staged_valid = 1'b0;
    if (s_axis_tvalid && sent.size() != 0) begin
      staged = sent.pop_front();
      staged_valid = 1'b1;
    end
  endfunction

  initial begin
    int frames_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("ingress test, seed %0d", seed);
    errors = 0;
    cycles = 0;
    seen_malformed = 0;
    seen_abort = 0;
    seen_end = 0;
    seen_start = 0;
    seen_overflow = 0;
    seen_ecc = 0;
    seen_corrected = 0;
    seen_pairs = 0;
    want_malformed = 0;
    want_end = 0;
    want_start = 0;
    ready_percent = 70;
    gap_percent = 10;
    grant_enable = 1'b1;
    compare_enable = 1'b1;
    model_reset();
    set_geometry(64, 16, BAYER_RGGB);
    cfg = '0;
    exposures = 0;
    model_limit_hits = 0;
    inj = '0;
    seq.test_start = 1'b0;
    window = 1'b0;
    test_over = 1'b0;
    test_model_due = 1'b0;
    test_end_auto = 1'b1;
    test_written = 1'b0;
    test_pair_latched = 1'b0;
    check_timing = 1'b0;
    check_dropped = 1'b1;
    start_test_with_sof = 1'b0;
    test_pushes = 0;
    last_push_cycle = 0;
    test_start_cycle = 0;
    waiting_cycle = 0;
    held_peak = 0;
    seen_inj_done = 0;
    want_dropped = 0;
    staged_valid = 1'b0;
    seq.run = 1'b0;
    seq.restart = 1'b0;
    seq.drop = 1'b0;
    seq.count_load = 1'b0;
    seq.count_value = '0;
    frame.flush = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    s_axis_tdest = '0;

    // Reset with the sensor streaming, and a beat in the first cycle after
    rst = 1'b1;
    s_axis_tvalid <= 1'b1;
    s_axis_tuser  <= 1'b1;
    repeat (2) @(posedge clk);
    if (s_axis_tready !== 1'b0) begin
      $error("tready high in reset");
      errors++;
    end
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (s_axis_tready !== 1'b1) begin
      $error("tready low in the first cycle after reset");
      errors++;
    end
    @(posedge clk);
    s_axis_tvalid <= 1'b0;
    s_axis_tuser  <= 1'b0;

    // Stopped state drops whole frames without faults
    $display("stopped state");
    send_frame(GOOD);
    send_frame(GOOD);
    drain();
    if (seen_pairs != 0 || seen_overflow != 0) begin
      $error("stopped state: %0d pairs out, %0d overflows", seen_pairs, seen_overflow);
      errors++;
    end
    check_counts("stopped state");

    // Start in mid-frame: the tail is dropped, then frames pass
    $display("start in mid-frame");
    seq.run <= 1'b1;
    @(posedge clk);
    send_frame(TAIL, 9);
    send_frame(GOOD);
    send_frame(GOOD);
    drain();
    check_counts("start in mid-frame");

    // Grant hold
    $display("grant hold");
    grant_enable  = 1'b0;
    frames_before = seq.frame_count;
    send_frame(GOOD);
    repeat (200) @(posedge clk);
    if (!seq.sof_waiting || seen_pairs != 2 * height * beats) begin
      $error("grant hold: sof_waiting %b, %0d pairs out", seq.sof_waiting, seen_pairs);
      errors++;
    end
    grant_enable = 1'b1;
    drain();
    if (seq.frame_count != frames_before + 1) begin
      $error("grant hold: frame count %0d, expected %0d", seq.frame_count, frames_before + 1);
      errors++;
    end
    check_counts("grant hold");

    // Every malformation, each followed by a good frame
    $display("malformed frames");
    send_frame(SHORT_BEAT, 2);
    send_frame(GOOD);
    drain();
    check_counts("short line");
    send_frame(SHORT_PIXEL, height - 1);
    send_frame(GOOD);
    send_frame(SHORT_PIXEL, 0);
    send_frame(GOOD);
    drain();
    check_counts("lane-0-only last beat");
    send_frame(LONG_LINE, 4);
    send_frame(GOOD);
    drain();
    check_counts("long line");
    send_frame(EOL_MISSING, 6);
    send_frame(GOOD);
    drain();
    check_counts("end of line missing");
    send_frame(ODD_LONG, 7);
    send_frame(GOOD);
    drain();
    check_counts("lane-0-only beat inside a line one pixel long");
    send_frame(EARLY_SOF, 5);
    send_frame(GOOD);
    send_frame(EARLY_SOF, height - 1);
    send_frame(GOOD);
    drain();
    check_counts("SOF inside a frame");
    send_frame(NO_SOF, 2);
    send_frame(GOOD);
    drain();
    check_counts("missing SOF");

    // The listed corner case at full rate: a line one pixel short, then SOF
    $display("short line followed at once by SOF");
    gap_percent   = 0;
    ready_percent = 100;
    send_frame(SHORT_PIXEL, height - 1);
    send_frame(GOOD);
    drain();
    gap_percent   = 10;
    ready_percent = 70;
    check_counts("short line then SOF");

    // Abort from outside in mid-frame
    $display("outside abort");
    for (int line = 0; line < 5; line++) begin
      for (int beat = 0; beat < beats; beat++)
      send_beat(line == 0 && beat == 0, beat == beats - 1, 1'b0);
    end
    drain();
    seq.drop <= 1'b1;
    model_state = M_DROP;
    @(posedge clk);
    seq.drop <= 1'b0;
    for (int line = 5; line < height; line++) begin
      for (int beat = 0; beat < beats; beat++) send_beat(1'b0, beat == beats - 1, 1'b0);
    end
    send_frame(GOOD);
    drain();
    check_counts("outside abort");

    // Abort from outside in the cycle after the grant, in which the granted
    // SOF leaves the head
    $display("outside abort at the grant");
    grant_enable  = 1'b0;
    ready_percent = 100;
    send_frame(GOOD);
    repeat (10) @(posedge clk);
    frames_before = seq.frame_count;
    @(negedge clk);
    if (!seq.sof_waiting || out.valid) begin
      $error("abort at the grant: sof_waiting %b, out.valid %b before the grant", seq.sof_waiting,
             out.valid);
      errors++;
    end
    seq.grant = 1'b1;
    @(negedge clk);
    seq.grant = 1'b0;
    if (!(u_dut.granted && u_dut.leave)) begin
      $error("abort at the grant: granted SOF not leaving in the cycle after the grant");
      errors++;
    end
    seq.drop = 1'b1;
    @(negedge clk);
    seq.drop = 1'b0;
    model_discard();
    repeat (20) @(posedge clk);
    if (seq.frame_count != frames_before + 1 || !frame.idle) begin
      $error("abort at the grant: frame count %0d, expected %0d, idle %b", seq.frame_count,
             frames_before + 1, frame.idle);
      errors++;
    end
    grant_enable = 1'b1;
    send_frame(GOOD);
    drain();
    ready_percent = 70;
    check_counts("outside abort at the grant");

    // Abort from outside in a cycle in which a beat leaves the head, then
    // with a beat held in the stalled output register
    for (int stalled = 0; stalled < 2; stalled++) begin
      string name;
      name = stalled ? "outside abort with the output stalled" : "outside abort as a beat leaves";
      $display("%s", name);
      grant_enable  = 1'b0;
      ready_percent = 100;
      send_frame(GOOD);
      repeat (10) @(posedge clk);
      grant_enable = 1'b1;
      repeat (40 + 17 * stalled) @(posedge clk);
      if (stalled) begin
        ready_percent = 0;
        repeat (3) @(posedge clk);
      end
      @(negedge clk);
      if (u_dut.state != u_dut.IN_FRAME || !out.valid || u_dut.leave == stalled[0] ||
          out.ready != !stalled[0]) begin
        $error("%s: state %0d, out.valid %b, out.ready %b, leave %b", name, u_dut.state, out.valid,
               out.ready, u_dut.leave);
        errors++;
      end
      seq.drop = 1'b1;
      @(negedge clk);
      seq.drop = 1'b0;
      model_discard();
      ready_percent = 100;
      repeat (20) @(posedge clk);
      if (!frame.idle || out.valid) begin
        $error("%s: idle %b, out.valid %b after the abort", name, frame.idle, out.valid);
        errors++;
      end
      send_frame(GOOD);
      drain();
      ready_percent = 70;
      check_counts(name);
    end

    // Load the frame counter
    $display("counter load");
    @(posedge clk);
    seq.count_load  <= 1'b1;
    seq.count_value <= 32'd1000;
    @(posedge clk);
    seq.count_load <= 1'b0;
    send_frame(GOOD);
    drain();
    if (seq.frame_count != 32'd1001) begin
      $error("counter load: frame count %0d, expected 1001", seq.frame_count);
      errors++;
    end
    check_counts("counter load");

    // Overflow at exactly 1,024 held pairs
    $display("overflow");
    grant_enable = 1'b0;
    gap_percent  = 0;
    send_beat(1'b1, 1'b0, 1'b0, 1'b0);
    for (int pair = 1; pair < EB_DEPTH - 1; pair++) send_beat(1'b0, 1'b0, 1'b0, 1'b0);
    repeat (10) @(posedge clk);
    if (seen_overflow != 0) begin
      $error("overflow raised at %0d pairs", EB_DEPTH - 1);
      errors++;
    end
    send_beat(1'b0, 1'b0, 1'b0, 1'b0);
    repeat (10) @(posedge clk);
    if (seen_overflow != 0) begin
      $error("overflow raised at %0d pairs", EB_DEPTH);
      errors++;
    end
    send_beat(1'b0, 1'b0, 1'b0, 1'b0);
    repeat (10) @(posedge clk);
    if (seen_overflow != 1) begin
      $error("overflow: %0d faults after %0d pairs, expected 1", seen_overflow, EB_DEPTH + 1);
      errors++;
    end
    model_gate = 1'b0;
    model_overflowed = 1'b1;
    send_frame(GOOD);
    if (seen_overflow != 1 || seq.sof_waiting !== 1'b1) begin
      $error("overflow: input not dropped after the fault");
      errors++;
    end
    pulse_restart(1'b0);
    grant_enable = 1'b1;
    repeat (20) @(posedge clk);
    if (seq.sof_waiting || out.valid) begin
      $error("restart: buffer not emptied");
      errors++;
    end
    gap_percent = 10;
    send_frame(GOOD);
    drain();
    check_counts("overflow and restart");

    // Flush in mid-frame, then a clean frame
    $display("flush in mid-frame");
    compare_enable = 1'b0;
    for (int line = 0; line < 7; line++) begin
      for (int beat = 0; beat < beats; beat++)
      send_beat(line == 0 && beat == 0, beat == beats - 1, 1'b0, 1'b0);
    end
    pulse_restart(1'b1);
    want_start = seen_start;
    repeat (5) @(posedge clk);
    compare_enable = 1'b1;

    // Flip stored bits while the frame waits for its grant. After the flush
    // the frame fills the head queue and then RAM words from 0, each word
    // holding two pairs (bits 0 to 36 and 37 to 73, over macro columns of 32
    // bits). Word 5 and 7 get a single flip in a data bit of the first and
    // the second pair, word 6 a double flip in check bits of the second pair
    // and word 8 one in check bits of the first pair, across two macros.
    grant_enable   = 1'b0;
    send_frame(GOOD);
    repeat (10) @(posedge clk);
    u_dut.u_buffer.g_pair.u_pair.u_ram.g_macros.g_row[0].g_column[0].u_macro.mem[5][3] ^= 1'b1;
    u_dut.u_buffer.g_pair.u_pair.u_ram.g_macros.g_row[0].g_column[2].u_macro.mem[6][2] ^= 1'b1;
    u_dut.u_buffer.g_pair.u_pair.u_ram.g_macros.g_row[0].g_column[2].u_macro.mem[6][3] ^= 1'b1;
    u_dut.u_buffer.g_pair.u_pair.u_ram.g_macros.g_row[0].g_column[1].u_macro.mem[7][6] ^= 1'b1;
    u_dut.u_buffer.g_pair.u_pair.u_ram.g_macros.g_row[0].g_column[0].u_macro.mem[8][31] ^= 1'b1;
    u_dut.u_buffer.g_pair.u_pair.u_ram.g_macros.g_row[0].g_column[1].u_macro.mem[8][0] ^= 1'b1;
    grant_enable = 1'b1;
    drain();
    if (seen_corrected != 2 || seen_ecc != 2) begin
      $error("buffer errors: %0d corrected, %0d data faults, expected 2 and 2", seen_corrected,
             seen_ecc);
      errors++;
    end
    seen_ecc = 0;
    check_counts("flush and buffer errors");

    // Stop: the frame in flight finishes, the next is dropped
    $display("stop");
    fork
      send_frame(GOOD);
      begin
        repeat (100) @(posedge clk);
        seq.run <= 1'b0;
      end
    join
    send_frame(GOOD);
    drain();
    check_counts("stop");
    seq.run <= 1'b1;

    // Reset in mid-traffic, then a clean frame
    $display("reset in mid-frame");
    compare_enable = 1'b0;
    fork
      send_frame(GOOD);
      begin
        repeat (150) @(posedge clk);
        rst <= 1'b1;
        repeat (3) @(posedge clk);
        rst <= 1'b0;
      end
    join
    model_reset();
    seq.run <= 1'b1;
    repeat (5) @(posedge clk);
    want_start = seen_start;
    want_end = seen_end;
    compare_enable = 1'b1;
    send_frame(GOOD);
    drain();
    check_counts("reset");

    // Random mix under heavy backpressure
    $display("random frames");
    ready_percent = 40;
    gap_percent   = 70;
    for (int index = 0; index < 12; index++) begin
      send_frame(frame_kind_e'($urandom_range(8)), $urandom_range(1, height - 1));
    end
    send_frame(GOOD);
    drain();
    check_counts("random frames");

    // Every pattern at the smallest and the largest width, with the output never stalled
    $display("test frames");
    ready_percent = 100;
    gap_percent   = 10;
    check_timing  = 1'b1;
    for (int shape = 0; shape < 2; shape++) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        string name;
        if (shape == 0) set_geometry(64, 16, BAYER_GRBG);
        else set_geometry(3840, 18, BAYER_BGGR);
        cfg.test_pattern = test_pattern_e'(pattern);
        name = $sformatf("test frame %0dx%0d, %s, pattern %0d", width, height, geom.bayer.name(),
                         pattern);
        $display("%s", name);
        pulse_test_start();
        drain();
        if (!test_written || !seq.test_running) begin
          $error("%s: written %b, test_running %b", name, test_written, seq.test_running);
          errors++;
        end
        check_counts(name);
      end
    end
    check_timing = 1'b0;

    // A late grant holds the generator back instead of overflowing the buffer
    $display("test frame behind a late grant");
    set_geometry(3840, 16, BAYER_RGGB);
    cfg.test_pattern = TEST_LFSR;
    grant_enable = 1'b0;
    held_peak = 0;
    pulse_test_start();
    repeat (3000) @(posedge clk);
    grant_enable = 1'b1;
    drain();
    $display("late grant: peak of %0d pairs held", held_peak);
    if (held_peak > EB_DEPTH || held_peak < EB_DEPTH - 1 || seen_overflow != 1) begin
      $error("late grant: peak of %0d pairs held, %0d overflows", held_peak, seen_overflow);
      errors++;
    end
    check_counts("test frame behind a late grant");

    // Sensor frames return at the first SOF after the test frame
    $display("return to sensor frames");
    set_geometry(64, 16, BAYER_GRBG);
    ready_percent = 70;
    send_frame(GOOD);
    send_frame(GOOD);
    drain();
    if (seq.test_running) begin
      $error("test_running still high after sensor frames");
      errors++;
    end
    check_counts("return to sensor frames");

    // Start a test while the next sensor frame waits at the head and the sensor streams on
    $display("test frame while the sensor streams");
    begin
      int starts_before;
      int ends_before;
      longint dropped_before;
      starts_before  = seen_start;
      ends_before    = seen_end;
      dropped_before = want_dropped;
      cfg.test_pattern = TEST_RAMP;
      fork
        repeat (6) send_frame(GOOD);
        begin
          wait (seen_start == starts_before + 1);
          grant_enable = 1'b0;
          wait (seen_end == ends_before + 1);
          while (out.valid || !frame.idle || !seq.sof_waiting) @(posedge clk);
          pulse_test_start();
          grant_enable = 1'b1;
        end
      join
      drain();
      if (want_dropped - dropped_before < height * beats) begin
        $error("sensor streaming: only %0d beats dropped", want_dropped - dropped_before);
        errors++;
      end
      $display("sensor streaming: %0d sensor beats dropped", want_dropped - dropped_before);
    end
    check_counts("test frame while the sensor streams");

    // Start a test in the cycle in which a sensor SOF arrives
    $display("test start with a sensor SOF");
    cfg.test_pattern = TEST_CHECKER;
    gap_percent = 0;
    send_frame(GOOD);
    drain();
    start_test_with_sof = 1'b1;
    repeat (4) send_frame(GOOD);
    drain();
    check_counts("test start with a sensor SOF");

    // Restart while the test frame is being written
    $display("restart during a test frame");
    gap_percent = 10;
    cfg.test_pattern = TEST_BARS;
    fork
      begin
        pulse_test_start();
        send_frame(GOOD);
      end
      begin
        repeat (300) @(posedge clk);
        pulse_restart(1'b0);
      end
    join
    if (seq.test_running) begin
      $error("restart: test_running still high");
      errors++;
    end
    send_frame(GOOD);
    drain();
    check_counts("restart during a test frame");

    // The generator takes the settings that appear in the cycle after the start
    $display("test frame settings from the cycle after the start");
    gap_percent   = 10;
    ready_percent = 70;
    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        set_geometry(3840, 18, BAYER_BGGR);
        cfg.test_pattern = TEST_LFSR;
        pulse_test_start_then(64, 16, BAYER_GRBG, TEST_RAMP);
      end else begin
        set_geometry(64, 16, BAYER_RGGB);
        cfg.test_pattern = TEST_CHECKER;
        pulse_test_start_then(128, 20, BAYER_GBRG, TEST_BARS);
      end
      drain();
      if (!test_written) begin
        $error("settings after the start: test frame of %0dx%0d not written", width, height);
        errors++;
      end
      check_counts($sformatf("test frame %0dx%0d set after the start", width, height));
      send_frame(GOOD);
      drain();
    end

    // Sensor beats stay dropped until the first SOF after test_end
    $display("drop window held until the test frame ends");
    begin
      longint dropped_before;
      int pairs_before;
      test_end_auto = 1'b0;
      set_geometry(64, 16, BAYER_GRBG);
      cfg.test_pattern = TEST_CHECKER;
      pulse_test_start();
      drain();
      dropped_before = want_dropped;
      pairs_before   = seen_pairs;
      send_frame(GOOD);
      send_frame(GOOD);
      drain();
      if (!seq.test_running || seen_pairs != pairs_before ||
          want_dropped - dropped_before != 2 * height * beats) begin
        $error("before test_end: test_running %b, %0d pairs out, %0d beats dropped",
               seq.test_running, seen_pairs - pairs_before, want_dropped - dropped_before);
        errors++;
      end
      pulse_test_end();
      send_frame(GOOD);
      drain();
      if (seq.test_running || seen_pairs != pairs_before + height * beats) begin
        $error("after test_end: test_running %b, %0d pairs out", seq.test_running,
               seen_pairs - pairs_before);
        errors++;
      end
      check_counts("drop window until test_end");

      // End the test frame in the middle of a sensor frame, whose rest is dropped
      pulse_test_start();
      drain();
      pairs_before = seen_pairs;
      fork
        repeat (3) send_frame(GOOD);
        begin
          repeat (100) @(posedge clk);
          pulse_test_end();
        end
      join
      drain();
      if (seq.test_running || seen_pairs != pairs_before + 2 * height * beats) begin
        $error("test_end in a sensor frame: test_running %b, %0d pairs out", seq.test_running,
               seen_pairs - pairs_before);
        errors++;
      end
      check_counts("test_end in a sensor frame");
      test_end_auto = 1'b1;
    end

    // Two test frames back to back, the second behind the first one's last line gap
    $display("test frame pairs");
    ready_percent = 100;
    check_timing  = 1'b1;
    cfg.test_pair = 1'b1;
    for (int shape = 0; shape < 3; shape++) begin
      string name;
      int starts_before;
      starts_before = seen_start;
      case (shape)
        0: begin
          set_geometry(64, 16, BAYER_GRBG);
          cfg.test_pattern = TEST_LFSR;
        end
        1: begin
          set_geometry(3840, 18, BAYER_BGGR);
          cfg.test_pattern = TEST_RAMP;
        end
        default: begin
          set_geometry(64, 16, BAYER_RGGB);
          set_exposures(3);
          cfg.test_pattern = TEST_BARS;
        end
      endcase
      name = $sformatf(
          "test frame pair %0dx%0d, E = %0d, pattern %0d",
          width,
          height,
          (exposures == 0) ? 1 : exposures,
          cfg.test_pattern
      );
      $display("%s", name);
      pulse_test_start();
      drain();
      if (!test_written || !seq.test_running || seen_start != starts_before + 2) begin
        $error("%s: written %b, test_running %b, %0d frames", name, test_written, seq.test_running,
               seen_start - starts_before);
        errors++;
      end
      check_counts(name);
    end
    check_timing = 1'b0;
    set_exposures(0);
    ready_percent = 70;
    set_geometry(64, 16, BAYER_GRBG);
    send_frame(GOOD);
    drain();
    check_counts("sensor frame after a test frame pair");

    // A restart between the two frames sends no second frame
    $display("test frame pair cut by a restart");
    begin
      int starts_before;
      int ends_before;
      starts_before = seen_start;
      ends_before = seen_end;
      cfg.test_pattern = TEST_CHECKER;
      pulse_test_start();
      wait (seen_start == starts_before + 1);
      grant_enable = 1'b0;
      wait (seen_end == ends_before + 1);
      repeat (30) @(posedge clk);
      pulse_restart(1'b0);
      grant_enable = 1'b1;
      repeat (3000) @(posedge clk);
      if (seq.test_running || u_dut.gen_busy || seen_start != starts_before + 1) begin
        $error("pair cut by a restart: test_running %b, generator busy %b, %0d frames",
               seq.test_running, u_dut.gen_busy, seen_start - starts_before);
        errors++;
      end
      send_frame(GOOD);
      drain();
      check_counts("test frame pair cut by a restart");
    end
    cfg.test_pair = 1'b0;

    // Flip bits on the way into the buffer
    $display("elastic buffer injection");
    begin
      int corrected_before;
      int ends_before;
      corrected_before = seen_corrected;
      arm_injection(1'b0, INJ_FRONTEND_ROW, 3);
      send_frame(GOOD);
      drain();
      if (seen_inj_done != 0 || seen_corrected != corrected_before) begin
        $error("injection for another store: %0d done, %0d corrected", seen_inj_done,
               seen_corrected - corrected_before);
        errors++;
      end
      inj.arm <= 1'b0;
      arm_injection(1'b0, INJ_ELASTIC, 3);
      send_frame(GOOD);
      drain();
      if (seen_inj_done != 1 || inj.arm || seen_corrected != corrected_before + 1) begin
        $error("single flip: %0d done, arm %b, %0d corrected", seen_inj_done, inj.arm,
               seen_corrected - corrected_before);
        errors++;
      end
      check_counts("single flip");

      // The word is used as received, so the frame is not compared
      compare_enable = 1'b0;
      ends_before = seen_end;
      arm_injection(1'b1, INJ_ELASTIC, 5);
      send_frame(GOOD);
      wait (seen_end == ends_before + 1);
      repeat (40) @(posedge clk);
      if (seen_inj_done != 2 || inj.arm || seen_ecc != 1) begin
        $error("double flip: %0d done, arm %b, %0d data faults", seen_inj_done, inj.arm, seen_ecc);
        errors++;
      end
      seen_ecc = 0;
      pulse_restart(1'b0);
      want_start = seen_start;
      want_end = seen_end;
      compare_enable = 1'b1;
      send_frame(GOOD);
      drain();
      check_counts("double flip");
    end

    // Staggered frames at small, middle and limit offsets
    $display("staggered frames");
    set_geometry(64, 16, BAYER_RGGB);
    ready_percent = 70;
    gap_percent   = 10;
    for (int count = 2; count <= 3; count++) begin
      set_exposures(count);
      send_hdr_offset(count, 1, 0);
      send_hdr_offset(count, 2, 0);
      send_hdr_offset(count, 20, 0);
    end
    ready_percent = 100;
    gap_percent   = 0;
    set_geometry(64, 1100, BAYER_RGGB);
    set_exposures(2);
    send_hdr_offset(2, 1023, 0);
    set_exposures(3);
    send_hdr_offset(3, 511, 0);
    begin
      int hits_before;
      hits_before = model_limit_hits;
      send_hdr_offset(3, 1022, 0);
      if (model_limit_hits == hits_before) begin
        $error("E = 3: the store limit was not reached");
        errors++;
      end
    end
    send_hdr_offset(3, 1023, 1);
    send_hdr_offset(3, 1, 0);
    set_geometry(64, 2100, BAYER_RGGB);
    set_exposures(2);
    begin
      int hits_before;
      hits_before = model_limit_hits;
      send_hdr_offset(2, 2046, 0);
      if (model_limit_hits == hits_before) begin
        $error("E = 2: the store limit was not reached");
        errors++;
      end
    end
    send_hdr_offset(2, 2047, 1);
    send_hdr_offset(2, 1, 0);

    // Every malformation of the exposure table, each followed by a good frame
    $display("staggered malformations");
    set_geometry(64, 16, BAYER_GBRG);
    ready_percent = 70;
    gap_percent   = 10;
    set_exposures(2);
    send_hdr_case("E = 2, index of 2", 2, 2, HDR_INDEX, 5);
    send_hdr_case("E = 2, index change inside a line", 2, 2, HDR_SWITCH, 4);
    send_hdr_case("E = 2, exposure 0 SOF before the last line", 2, 2, HDR_EARLY_SOF, 9);
    send_hdr_case("E = 2, second SOF of exposure 1", 2, 2, HDR_SECOND_SOF, 3);
    send_hdr_case("E = 2, exposure 1 without SOF", 2, 2, HDR_NO_SOF, 0);
    send_hdr_case("E = 2, exposure 0 past its last line", 2, 2, HDR_AFTER_END, 0);
    send_hdr_case("E = 2, offset 0", 2, 0, HDR_GOOD, 0);
    send_hdr_case("E = 2, last line before its quad", 2, 1, HDR_QUAD_SWAP, 7);
    send_hdr_case("E = 2, short line then exposure 1 SOF", 2, 2, HDR_SHORT_THEN_SOF, 2);
    set_exposures(3);
    send_hdr_case("E = 3, index of 3", 3, 2, HDR_INDEX, 6);
    send_hdr_case("E = 3, index change inside a line", 3, 2, HDR_SWITCH, 0);
    send_hdr_case("E = 3, exposure 2 SOF before exposure 1", 3, 2, HDR_SOF_ORDER, 0);
    send_hdr_case("E = 3, exposure 0 SOF before the last line", 3, 2, HDR_EARLY_SOF, 17);
    send_hdr_case("E = 3, exposure 2 without SOF", 3, 3, HDR_NO_SOF, 0);
    send_hdr_case("E = 3, offset 0", 3, 0, HDR_GOOD, 0);
    send_hdr_case("E = 3, last line before its quad", 3, 1, HDR_QUAD_SWAP, 3);
    set_exposures(1);
    send_hdr_case("E = 1, index of 1", 1, 0, HDR_INDEX, 4);
    set_exposures(0);
    send_hdr_case("E = 0 counts as 1, index of 1", 1, 0, HDR_INDEX, 9);

    // A short line in exposure 0 followed at once by exposure 1's SOF, at full rate
    $display("short line then exposure 1 SOF at full rate");
    ready_percent = 100;
    gap_percent   = 0;
    set_exposures(2);
    send_hdr_case("full rate, short line then exposure 1 SOF", 2, 3, HDR_SHORT_THEN_SOF, 3);

    // Random staggered frames under backpressure
    $display("random staggered frames");
    ready_percent = 50;
    gap_percent   = 40;
    for (int index = 0; index < 16; index++) begin
      int count;
      count = $urandom_range(1, 3);
      set_exposures(count);
      send_hdr_frame(count, $urandom_range(0, 4), hdr_kind_e'($urandom_range(9)), $urandom_range(
                     0, height + 1));
      send_hdr_frame(count, 2);
      drain();
    end
    check_counts("random staggered frames");

    // Staggered test frames, every pattern at the smallest width and LFSR at the largest
    $display("staggered test frames");
    ready_percent = 100;
    gap_percent   = 10;
    check_timing  = 1'b1;
    for (int count = 2; count <= 3; count++) begin
      set_exposures(count);
      for (int pattern = 0; pattern < 5; pattern++) begin
        string name;
        if (pattern < 4) begin
          set_geometry(64, 16, BAYER_GRBG);
          cfg.test_pattern = test_pattern_e'(pattern);
        end else begin
          set_geometry(3840, 18, BAYER_BGGR);
          cfg.test_pattern = TEST_LFSR;
        end
        name = $sformatf("test frame E = %0d, %0dx%0d, pattern %0d", count, width, height,
                         cfg.test_pattern);
        $display("%s", name);
        pulse_test_start();
        drain();
        if (!test_written || !seq.test_running) begin
          $error("%s: written %b, test_running %b", name, test_written, seq.test_running);
          errors++;
        end
        check_counts(name);
      end
    end
    check_timing = 1'b0;

    // The buffer-full pause holds a staggered test frame behind a late grant
    $display("staggered test frame behind a late grant");
    set_geometry(3840, 16, BAYER_RGGB);
    set_exposures(3);
    cfg.test_pattern = TEST_RAMP;
    grant_enable = 1'b0;
    held_peak = 0;
    begin
      int overflows_before;
      overflows_before = seen_overflow;
      pulse_test_start();
      repeat (3000) @(posedge clk);
      grant_enable = 1'b1;
      drain();
      $display("late grant, E = 3: peak of %0d pairs held", held_peak);
      if (held_peak > EB_DEPTH || held_peak < EB_DEPTH - 1 || seen_overflow != overflows_before) begin
        $error("late grant, E = 3: peak of %0d pairs held, %0d overflows", held_peak,
               seen_overflow - overflows_before);
        errors++;
      end
    end
    check_counts("staggered test frame behind a late grant");

    // Sensor frames resume only at an exposure 0 SOF
    $display("return to staggered sensor frames");
    set_geometry(64, 16, BAYER_GRBG);
    set_exposures(2);
    ready_percent = 70;
    send_line(1, 1'b1);
    send_hdr_frame(2, 2);
    send_hdr_frame(2, 2);
    drain();
    if (seq.test_running) begin
      $error("test_running still high after staggered sensor frames");
      errors++;
    end
    check_counts("return to staggered sensor frames");
    set_exposures(0);

    // Saturate TEST_DROPPED
    $display("TEST_DROPPED saturation");
    check_dropped = 1'b0;
    @(posedge clk);
    force u_dut.dropped = 32'hFFFF_FFFD;
    @(posedge clk);
    release u_dut.dropped;
    want_dropped  = 64'hFFFF_FFFD;
    check_dropped = 1'b1;
    pulse_test_start();
    repeat (6) send_beat(1'b0, 1'b0, 1'b0, 1'b0);
    drain();
    send_frame(GOOD);
    drain();
    if (seq.test_dropped !== 32'hFFFF_FFFF) begin
      $error("TEST_DROPPED %h, expected saturation", seq.test_dropped);
      errors++;
    end
    check_counts("TEST_DROPPED saturation");

    if (seen_overflow != 1) begin
      $error("%0d overflow faults in all, expected 1", seen_overflow);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "ingress test failed");
    end
    $finish;
  end

endmodule
