// Tone grid testbench

module tb_tone_grid;
  import klt_pkg::*;

  localparam int unsigned CLOCK_NS = 3;
  localparam int unsigned LATENCY = TONE_LOOKUP_LATENCY;
  localparam int unsigned MAX_DELAY = 16;
  localparam int unsigned BUILD_LIMIT = 370;
  localparam int unsigned SETTLE_LIMIT = 20000;
  localparam int unsigned LOG_LIMIT = 20;
  localparam int unsigned BUILD_FLUSH_DELAY = 30;
  localparam int unsigned FRAME_TAIL = 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLOCK_NS / 2.0) clk = !clk;

  // Run settings
  string vectors;
  int unsigned stall;
  int unsigned stat_delay;
  longint unsigned watchdog;
  longint unsigned cycle;
  int unsigned errors;

  // Design under test
  geom_cfg_t geom;
  tone_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;
  logic en;
  logic flush;
  logic frame_start;
  logic look_valid;
  logic [PAIR_W-1:0] look_col;
  logic [HEIGHT_W-2:0] look_row;
  tone_node_t [3:0] node;
  logic [3:0][TONE_WEIGHT_W-1:0] spatial;
  logic stat_valid;
  logic [PAIR_W-1:0] stat_col;
  logic [HEIGHT_W-2:0] stat_row;
  logic [TONE_LOG_W-1:0] stat_level;
  logic busy;
  logic [CORR_W-1:0] corrected;
  logic uncorrectable;
  klt_tone_if link ();

  // In flight from the cycle after a grant to the frame end, and through a test sequence
  logic frame_active;
  logic sequence_active;
  assign link.in_flight = frame_active || sequence_active;

  klt_tone_grid u_dut (
      .clk          (clk),
      .rst          (rst),
      .en           (en),
      .flush        (flush),
      .geom         (geom),
      .cfg          (cfg),
      .seq          (link),
      .frame_start  (frame_start),
      .look_valid   (look_valid),
      .look_col     (look_col),
      .look_row     (look_row),
      .node         (node),
      .spatial      (spatial),
      .stat_valid   (stat_valid),
      .stat_col     (stat_col),
      .stat_row     (stat_row),
      .stat_level   (stat_level),
      .busy         (busy),
      .corrected    (corrected),
      .uncorrectable(uncorrectable),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic fail(input string message);
    if (errors < LOG_LIMIT) $error("[%0d] %s", cycle, message);
    errors++;
  endtask

  // Configuration from a C line
  tone_cfg_t pending_cfg;
  geom_cfg_t pending_geom;

  task automatic read_config(input int handle);
    int value[13];
    int mantissa;
    int shift;
    int point;
    foreach (value[index]) void'($fscanf(handle, "%d", value[index]));
    pending_geom = '0;
    pending_geom.width = WIDTH_W'(value[0]);
    pending_geom.height = HEIGHT_W'(value[1]);
    pending_cfg = cfg;
    pending_cfg.zone_cols = 6'(value[2]);
    pending_cfg.zone_rows = 5'(value[3]);
    pending_cfg.zone_w = 8'(value[4]);
    pending_cfg.zone_h = 8'(value[5]);
    pending_cfg.step_x = 16'(value[6]);
    pending_cfg.step_y = 16'(value[7]);
    pending_cfg.step_x_last = 16'(value[8]);
    pending_cfg.step_y_last = 16'(value[9]);
    pending_cfg.boost = TONE_LIMIT_W'(value[10]);
    pending_cfg.cut = TONE_LIMIT_W'(value[11]);
    pending_cfg.alpha = TONE_ALPHA_W'(value[12]);
    for (int area = 0; area < TONE_AREAS; area++) begin
      void'($fscanf(handle, "%d %d", mantissa, shift));
      pending_cfg.recip_mantissa[area] = 16'(mantissa);
      pending_cfg.recip_shift[area] = 6'(shift);
    end
    for (int index = 0; index < TONE_CURVE_NODES; index++) begin
      void'($fscanf(handle, "%d", point));
      pending_cfg.curve[index] = TONE_LOG_W'(point);
    end
  endtask

  // Quad levels, the same hash as the vector generator
  function automatic logic [TONE_LOG_W-1:0] quad_level(
      int unsigned k, int unsigned m, int unsigned seed, longint unsigned offset,
      longint unsigned gx, longint unsigned gy, longint unsigned noise);
    longint unsigned x;
    x = (longint'(k) * 64'd2654435761 + longint'(m) * 64'd40503 + longint'(seed) * 64'd97) &
        64'hFFFF_FFFF;
    x = x ^ (x >> 15);
    x = (x * 64'd2246822519) & 64'hFFFF_FFFF;
    x = x ^ (x >> 13);
    return TONE_LOG_W'((offset + gx * m + gy * k + x % (noise + 1)) % (TONE_LOG_MAX + 1));
  endfunction

  // Expected lookups and node writes of the current frame
  typedef struct {
    int unsigned k;
    int unsigned m;
    int level[4];
    int gain[4];
    int weight[4];
  } answer_t;

  typedef struct {
    int unsigned address;
    int level;
    int gain;
  } write_t;

  answer_t answers[$];
  int answer_of[longint];
  write_t writes_expected[$];
  int unsigned writes_seen;
  int unsigned answers_checked;
  int unsigned quad_cols;

  // Check each answer while the lookup it belongs to is the fourth en-cycle back
  typedef struct packed {
    logic valid;
    int   pointer;
  } issued_t;

  issued_t issued[LATENCY];
  int last_checked;

  always @(posedge clk) begin
    if (rst || flush) begin
      foreach (issued[index]) issued[index] <= '{valid: 1'b0, pointer: -1};
      last_checked = -1;
    end else begin
      if (issued[LATENCY-1].valid && issued[LATENCY-1].pointer >= 0) begin
        answer_t want;
        want = answers[issued[LATENCY-1].pointer];
        for (int corner = 0; corner < 4; corner++) begin
          if (node[corner].level !== TONE_LOG_W'(want.level[corner]) ||
              node[corner].gain !== TONE_GAIN_W'(want.gain[corner]) ||
              spatial[corner] !== TONE_WEIGHT_W'(want.weight[corner])) begin
            fail($sformatf(
                 "quad (%0d, %0d) corner %0d: node (%0d, %0d) weight %0d, expected (%0d, %0d) %0d",
                 want.k,
                 want.m,
                 corner,
                 node[corner].level,
                 $signed(
                     node[corner].gain
                 ),
                 spatial[corner],
                 want.level[corner],
                 want.gain[corner],
                 want.weight[corner]
                 ));
          end
        end
        if (issued[LATENCY-1].pointer != last_checked) answers_checked++;
        last_checked = issued[LATENCY-1].pointer;
      end
      if (en) begin
        issued[0].valid <= look_valid;
        issued[0].pointer <= look_valid && answer_of.exists(
            longint'(look_row) * quad_cols + look_col
        ) ? answer_of[longint'(look_row)*quad_cols+look_col] : -1;
        for (int index = 1; index < LATENCY; index++) issued[index] <= issued[index-1];
      end
    end
  end

  // Check the nodes as they are built
  logic writes_free;

  always @(posedge clk) begin
    if (!rst && u_dut.build_write) begin
      if (!writes_free && writes_seen < writes_expected.size()) begin
        write_t want;
        want = writes_expected[writes_seen];
        if (u_dut.build_addr !== TONE_NODE_ADDR_W'(want.address) ||
            u_dut.build_node.level !== TONE_LOG_W'(want.level) ||
            u_dut.build_node.gain !== TONE_GAIN_W'(want.gain)) begin
          fail($sformatf(
               "node write %0d: address %0d (%0d, %0d), expected %0d (%0d, %0d)",
               writes_seen,
               u_dut.build_addr,
               u_dut.build_node.level,
               $signed(
                   u_dut.build_node.gain
               ),
               want.address,
               want.level,
               want.gain
               ));
        end
      end
      writes_seen++;
    end
  end

  // Count corrections, errors and flips
  int unsigned corrected_count;
  int unsigned broken_count;
  int unsigned flips_done;
  int unsigned flips_armed;
  longint unsigned broken_cycle;

  always @(posedge clk) begin
    if (!rst) begin
      if ($isunknown({busy, corrected, uncorrectable, inj_done, link.grid_valid}))
        fail("unknown value on an output");
      corrected_count += corrected;
      if (uncorrectable) begin
        broken_count++;
        broken_cycle = cycle;
        $display("[%0d] uncorrectable node read", cycle);
      end
      if (inj_done) begin
        flips_done++;
        inj.arm <= 1'b0;
        $display("[%0d] flip written into target %0d", cycle, inj.target);
      end
    end
  end

  // Stimulus helpers
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  typedef struct packed {
    logic                  valid;
    logic [PAIR_W-1:0]     col;
    logic [HEIGHT_W-2:0]   row;
    logic [TONE_LOG_W-1:0] level;
  } stat_t;

  stat_t stat_line[MAX_DELAY];
  longint unsigned last_stat_cycle;

  // One cycle of the pixel path; returns once an en-cycle has passed
  task automatic step(input logic lookup, input int unsigned k, input int unsigned m,
                      input logic [TONE_LOG_W-1:0] level);
    logic stalled;
    do begin
      stalled = chance(stall);
      en = !stalled;
      look_valid = lookup;
      look_col = PAIR_W'(m);
      look_row = (HEIGHT_W - 1)'(k);
      stat_valid = stat_line[stat_delay-1].valid;
      stat_col = stat_line[stat_delay-1].col;
      stat_row = stat_line[stat_delay-1].row;
      stat_level = stat_line[stat_delay-1].level;
      @(negedge clk);
      if (!stalled) frame_start = 1'b0;
    end while (stalled);
    if (stat_valid) last_stat_cycle = cycle;
    for (int index = MAX_DELAY - 1; index > 0; index--) stat_line[index] = stat_line[index-1];
    stat_line[0] = '{valid: lookup, col: PAIR_W'(m), row: (HEIGHT_W - 1)'(k), level: level};
  endtask

  task automatic idle_path();
    en = 1'b1;
    look_valid = 1'b0;
    stat_valid = 1'b0;
    frame_start = 1'b0;
  endtask

  // Recovery after an uncorrectable read: flush two cycles later
  task automatic recover();
    idle_path();
    repeat (2) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    foreach (stat_line[index]) stat_line[index] = '0;
    $display("[%0d] recovery flush", cycle);
  endtask

  task automatic wait_idle(output longint unsigned took);
    longint unsigned begin_cycle;
    begin_cycle = cycle;
    idle_path();
    while (busy) begin
      @(negedge clk);
      if (cycle - begin_cycle > SETTLE_LIMIT) begin
        fail("grid still busy long after the frame");
        break;
      end
    end
    took = cycle - last_stat_cycle;
  endtask

  // Frame window totals from one grant to the next
  int expect_corrected;
  int expect_broken;
  int unsigned broken_before;
  int unsigned corrected_before;
  logic window_open;
  longint unsigned build_worst;
  logic granted_valid;
  logic [TONE_GRID_FRAME_W-1:0] granted_frame;

  task automatic close_window();
    if (window_open) begin
      if (corrected_count - corrected_before != expect_corrected)
        fail($sformatf(
             "%0d corrections in the frame, expected %0d",
             corrected_count - corrected_before,
             expect_corrected
             ));
      if ((broken_count - broken_before) != expect_broken)
        fail($sformatf(
             "%0d uncorrectable reads in the frame, expected %0d",
             broken_count - broken_before,
             expect_broken
             ));
    end
    corrected_before = corrected_count;
    broken_before = broken_count;
    window_open = 1'b0;
  endtask

  // Start armed for the next grant, in its cycle (0) or the cycle after (1)
  int grant_start;

  task automatic grant(input int unsigned count, input int want_valid, input int want_frame);
    close_window();
    idle_path();
    link.grant = 1'b1;
    link.frame_count = count;
    link.start = grant_start == 0;
    @(negedge clk);
    link.grant = 1'b0;
    link.start = grant_start == 1;
    frame_active = 1'b1;
    cfg = pending_cfg;
    geom = pending_geom;
    @(negedge clk);
    link.start = 1'b0;
    if (grant_start >= 0) $display("[%0d] start in grant cycle %0d", cycle, grant_start);
    grant_start = -1;
    if (link.grid_valid !== 1'(want_valid) || link.grid_frame !== TONE_GRID_FRAME_W'(want_frame))
      fail($sformatf(
           "grant %0d: grid (%b, %0d), expected (%0d, %0d)",
           count,
           link.grid_valid,
           link.grid_frame,
           want_valid,
           want_frame
           ));
    $display("[%0d] grant %0d, grid valid %b of frame %0d", cycle, count, link.grid_valid,
             link.grid_frame);
    granted_valid = link.grid_valid;
    granted_frame = link.grid_frame;
    window_open   = 1'b1;
  endtask

  task automatic pulse(input string name);
    idle_path();
    case (name)
      "start": link.start = 1'b1;
      "test_start": begin
        link.test_start = 1'b1;
        sequence_active = 1'b1;
      end
      "test_end": begin
        link.test_end   = 1'b1;
        sequence_active = 1'b0;
      end
      default: $fatal(1, "unknown event %s", name);
    endcase
    @(negedge clk);
    link.start = 1'b0;
    link.test_start = 1'b0;
    link.test_end = 1'b0;
  endtask

  task automatic pulse_event(input string name);
    pulse(name);
    $display("[%0d] %s", cycle, name);
    repeat (4) @(negedge clk);
  endtask

  // Event for the next frame, at the start of a quad row or in the last build
  string during_name;
  int during_row;

  // Event for the next frame, some cycles after its pass and before its end
  string drain_name;
  int drain_cycles;

  // Read the Q, B and X lines of a frame
  task automatic read_frame(input int handle);
    string kind;
    answers = {};
    answer_of.delete();
    writes_expected = {};
    forever begin
      void'($fscanf(handle, "%s", kind));
      case (kind)
        "Q": begin
          answer_t answer;
          void'($fscanf(handle, "%d %d", answer.k, answer.m));
          for (int corner = 0; corner < 4; corner++)
          void'($fscanf(handle, "%d %d", answer.level[corner], answer.gain[corner]));
          for (int corner = 0; corner < 4; corner++)
          void'($fscanf(handle, "%d", answer.weight[corner]));
          answer_of[longint'(answer.k)*quad_cols+answer.m] = answers.size();
          answers.push_back(answer);
        end
        "B": begin
          write_t write;
          void'($fscanf(handle, "%d %d %d", write.address, write.level, write.gain));
          writes_expected.push_back(write);
        end
        "X": void'($fscanf(handle, "%d %d", expect_corrected, expect_broken));
        "N": return;
        default: $fatal(1, "bad line kind %s inside a frame", kind);
      endcase
    end
  endtask

  task automatic run_frame(input int handle);
    int seed;
    longint offset;
    longint gx;
    longint gy;
    longint noise;
    int flush_row;
    int lead;
    int gap;
    int unsigned quad_rows;
    logic aborted;
    longint unsigned took;
    void'($fscanf(
        handle, "%d %d %d %d %d %d %d %d", seed, offset, gx, gy, noise, flush_row, lead, gap
    ));
    quad_cols = geom.width >> 1;
    quad_rows = geom.height >> 1;
    read_frame(handle);
    writes_seen = 0;
    answers_checked = 0;
    aborted = 1'b0;
    broken_before = broken_count;

    // Leave the grid time to load its first node rows
    idle_path();
    repeat (lead) @(negedge clk);

    frame_start = 1'b1;
    for (int k = 0; k < quad_rows && !aborted; k++) begin
      if (k == flush_row) begin
        idle_path();
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        foreach (stat_line[index]) stat_line[index] = '0;
        $display("[%0d] flush at quad row %0d", cycle, k);
        aborted = 1'b1;
        break;
      end
      if (k == during_row) begin
        pulse(during_name);
        $display("[%0d] %s at quad row %0d", cycle, during_name, k);
      end
      for (int beat = 0; beat < gap; beat++) begin
        step(1'b0, k, 0, '0);
        if (broken_count != broken_before) break;
      end
      for (int m = 0; m < quad_cols; m++) begin
        if (broken_count != broken_before) break;
        step(1'b1, k, m, quad_level(k, m, seed, offset, gx, gy, noise));
      end
      if (broken_count != broken_before) begin
        recover();
        aborted = 1'b1;
      end
    end
    if (!aborted) begin
      for (int beat = 0; beat < stat_delay; beat++) step(1'b0, 0, 0, '0);
    end

    // An event or a flush row past the frame lands while the last zone row is built
    if (!aborted && during_row >= int'(quad_rows)) begin
      idle_path();
      repeat (BUILD_FLUSH_DELAY) @(negedge clk);
      pulse(during_name);
      $display("[%0d] %s during the last build", cycle, during_name);
    end
    if (!aborted && flush_row >= int'(quad_rows)) begin
      idle_path();
      repeat (BUILD_FLUSH_DELAY) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      $display("[%0d] flush during the last build", cycle);
      aborted = 1'b1;
    end
    if (!aborted && broken_count != broken_before) begin
      recover();
      aborted = 1'b1;
    end
    wait_idle(took);

    // Check what the frame built and looked up
    if (!aborted) begin
      if (took > build_worst) build_worst = took;
      if (took > BUILD_LIMIT)
        fail($sformatf("last zone row built %0d cycles after its last quad", took));
      if (!writes_free && writes_seen != writes_expected.size())
        fail($sformatf("%0d nodes built, expected %0d", writes_seen, writes_expected.size()));
      if (answers_checked != answers.size())
        fail($sformatf("%0d lookups checked, expected %0d", answers_checked, answers.size()));
    end else if (writes_seen > writes_expected.size() && writes_expected.size() != 0) begin
      fail($sformatf(
           "%0d nodes built in an aborted frame of %0d", writes_seen, writes_expected.size()));
    end
    $display(
        "[%0d] frame done: %0d nodes built, %0d lookups checked%s, last row built in %0d cycles",
        cycle, writes_seen, answers_checked, aborted ? " (aborted)" : "", took);

    // Drain the frame behind the unit, then end it
    if (!aborted && drain_cycles >= 0) begin
      repeat (drain_cycles) @(negedge clk);
      pulse(drain_name);
      $display("[%0d] %s %0d cycles after the pass", cycle, drain_name, drain_cycles);
    end
    if (!aborted) repeat (FRAME_TAIL) @(negedge clk);
    frame_active = 1'b0;
    if (link.grid_valid !== granted_valid || link.grid_frame !== granted_frame)
      fail($sformatf(
           "frame end: grid (%b, %0d), granted (%b, %0d)",
           link.grid_valid,
           link.grid_frame,
           granted_valid,
           granted_frame
           ));
    $display("[%0d] frame end", cycle);
    during_row   = -1;
    drain_cycles = -1;
    writes_free  = 1'b0;
  endtask

  initial begin
    int handle;
    string kind;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors given");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("stat_delay=%d", stat_delay)) stat_delay = 3;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 64'd20_000_000;
    if (stat_delay < 1 || stat_delay > MAX_DELAY) $fatal(1, "stat_delay out of range");
    cycle = 0;
    errors = 0;
    corrected_count = 0;
    broken_count = 0;
    flips_done = 0;
    flips_armed = 0;
    window_open = 1'b0;
    build_worst = 0;
    during_row = -1;
    drain_cycles = -1;
    grant_start = -1;
    writes_free = 1'b0;
    frame_active = 1'b0;
    sequence_active = 1'b0;
    cfg = '0;
    cfg.strength = 9'd256;
    geom = '0;
    inj = '0;
    flush = 1'b0;
    link.grant = 1'b0;
    link.frame_count = '0;
    link.start = 1'b0;
    link.test_start = 1'b0;
    link.test_end = 1'b0;
    foreach (stat_line[index]) stat_line[index] = '0;
    idle_path();

    handle = $fopen(vectors, "r");
    if (handle == 0) $fatal(1, "cannot open %s", vectors);
    void'($fscanf(handle, "%s", kind));
    if (kind != "C") $fatal(1, "vectors must start with a configuration");
    read_config(handle);
    cfg  = pending_cfg;
    geom = pending_geom;
    $display("running %s: %0dx%0d, %0d x %0d zones, stall %0d%%", vectors, geom.width, geom.height,
             cfg.zone_cols, cfg.zone_rows, stall);

    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);

    while ($fscanf(
        handle, "%s", kind
    ) == 1) begin
      case (kind)
        "C": read_config(handle);
        "E": begin
          string name;
          void'($fscanf(handle, "%s", name));
          pulse_event(name);
        end
        "I": begin
          int target;
          int double_flip;
          int bit_index;
          void'($fscanf(handle, "%d %d %d", target, double_flip, bit_index));
          inj.target = INJ_TARGET_W'(target);
          inj.double_flip = 1'(double_flip);
          inj.bit_index = INJ_BIT_W'(bit_index);
          inj.arm = 1'b1;
          flips_armed++;
          $display("[%0d] flip armed in target %0d", cycle, target);
        end
        "G": begin
          int count;
          int want_valid;
          int want_frame;
          void'($fscanf(handle, "%d %d %d", count, want_valid, want_frame));
          grant(count, want_valid, want_frame);
        end
        "W": void'($fscanf(handle, "%s %d", during_name, during_row));
        "D": void'($fscanf(handle, "%s %d", drain_name, drain_cycles));
        "S": void'($fscanf(handle, "%d", grant_start));
        "U": writes_free = 1'b1;
        "F": run_frame(handle);
        default: $fatal(1, "bad line kind %s", kind);
      endcase
    end
    $fclose(handle);
    close_window();

    if (flips_done != flips_armed)
      fail($sformatf("%0d flips written, %0d armed", flips_done, flips_armed));
    $display("%0d corrections, %0d uncorrectable reads, worst last-row build %0d cycles",
             corrected_count, broken_count, build_worst);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
