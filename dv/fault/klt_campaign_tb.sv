// Test frame and fault campaign testbench

`timescale 1ns / 1ps

module klt_campaign_tb;
  import klt_tb_pkg::*;

  localparam int unsigned STATUS_COMMIT_FAILED = 7;
  localparam int unsigned IRQ_COMMIT_FAILED = 4;
  localparam int unsigned PAIR_LIMIT = 16;
  localparam int unsigned SHADING_ACTIVE = 9;
  localparam int unsigned GAMMA_ACTIVE = 10;
  localparam int unsigned CORRECTED_OFFSET = 16;
  localparam int unsigned FAULTS_OFFSET = 20;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_COUNTER_BIT = 9;
  localparam int unsigned RECORD_BEATS = 2;

  // DMA figures of the DMA specification: the AW slice holds two granted
  // bursts, and the statistics FIFO 32 words
  localparam int unsigned SLICE_DEPTH = 2;
  localparam int unsigned STATS_FIFO_WORDS = 32;

  // Injection targets by name
  localparam int unsigned Y_BURST_QUEUE = 15;
  localparam int unsigned UV_BURST_QUEUE = 16;
  localparam int unsigned W_ORDER_QUEUE = 17;
  localparam int unsigned RESPONSE_ORDER_QUEUE = 18;
  localparam int unsigned HISTOGRAM_BANK = 19;
  localparam int unsigned LEDGER = 20;

  logic reference_mark;

  klt_tb_harness h (.extra_detect(reference_mark));

  // ------------------------------------------------------------------
  // Reference beat: SOF number (1 for the first frame), line and pair
  int reference_sof = -1;
  int reference_line = 0;
  int reference_pair = 0;
  bit reference_seen = 0;
  longint unsigned reference_cycle = 0;

  assign reference_mark = h.s_axis_tvalid === 1'b1 && !reference_seen &&
      int'(h.s_axis_tuser ? h.sof_count + 1 : h.sof_count) == reference_sof &&
      int'(h.s_axis_tuser ? 0 : h.beat_line) == reference_line &&
      int'(h.s_axis_tuser ? 0 : h.beat_pair) == reference_pair;

  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1 && reference_mark) begin
      reference_seen  = 1;
      reference_cycle = h.cycle;
    end
  end

  // ------------------------------------------------------------------
  // Records on the write channel

  // A record field that the testbench checks itself is copied from the record
  // into the expectation before the response reaches the scoreboard
  int unsigned free_corrected_from = 0;
  int unsigned scrubbed_frame = 0;
  int unsigned test_fault_count = 0;

  // An upset of copy A at a grant may reach the aborted frame's descriptor,
  // whose record then carries the count with the upset bit flipped, at the
  // record slot of that count. Move the expectation there.
  int flipped_slot = -1;
  logic [31:0] flipped_count = '0;

  function automatic void take_record(input record_t record);
    int slot;
    logic [31:0] expected_bytes[$];
    logic [31:0] expected_faults;
    if (flipped_slot >= 0 && record.words[0] == flipped_count) begin
      $display("record: frame %0d recorded with count %0d, the upset bit flipped",
               h.scoreboard.slot_count[flipped_slot], flipped_count);
      h.scoreboard.slot_meta[flipped_slot] = h.scoreboard.slot_meta[flipped_slot] +
          40'(flipped_count % 16 * RECORD_BYTES) -
          40'(h.scoreboard.slot_count[flipped_slot] % 16 * RECORD_BYTES);
      h.scoreboard.slot_count[flipped_slot] = flipped_count;
      h.patch_record(flipped_slot, 0, flipped_count);
      flipped_slot = -1;
    end
    slot = h.expected_slot(record.words[0]);
    if (slot < 0) return;

    if (free_corrected_from != 0 && record.words[0] >= free_corrected_from)
      h.patch_record(slot, CORRECTED_OFFSET, record.words[4]);

    // A staging word corrected between frames counts in the next frame's record
    if (scrubbed_frame != 0 && record.words[0] == scrubbed_frame) begin
      if (record.words[4] != 32'd1)
        tb_error($sformatf(
                 "record of frame %0d counts %0d corrections, expected the 1 made before its grant",
                 scrubbed_frame,
                 record.words[4]
                 ));
      h.patch_record(slot, CORRECTED_OFFSET, 32'd1);
    end

    // The TEST_FRAME fault may come after the next frame's grant
    if (record.words[0] == test_fault_count) begin
      void'(read_hex($sformatf("%s/rec_%0d.hex", h.vector_directory, slot), expected_bytes));
      expected_faults = {
        expected_bytes[FAULTS_OFFSET+3][7:0],
        expected_bytes[FAULTS_OFFSET+2][7:0],
        expected_bytes[FAULTS_OFFSET+1][7:0],
        expected_bytes[FAULTS_OFFSET][7:0]
      };
      if (record.words[5] == (expected_faults | (32'd1 << FLT_TEST_FRAME_BIT))) begin
        $display("record: frame %0d carries the TEST_FRAME fault of the test frame before it",
                 record.words[0]);
        h.patch_record(slot, FAULTS_OFFSET, record.words[5]);
      end
    end
  endfunction

  // Beats of the moved statistics block by block word, with the cycle in
  // which each was taken
  longint unsigned block_word_taken[int unsigned];
  logic [39:0] moved_block_base = '0;

  function automatic void take_block(input watch_burst_t burst);
    if (moved_block_base == '0 || burst.address.addr < moved_block_base ||
        burst.address.addr >= moved_block_base + 40'h1000)
      return;
    for (int beat = 0; beat < int'(burst.address.beats); beat++)
    block_word_taken[int'((burst.address.addr-moved_block_base)/BEAT_BYTES)+beat] =
        burst.beat[beat].taken;
  endfunction

  always @(h.written) begin
    watch_burst_t burst;
    while (h.written_q.size() != 0) begin
      burst = h.written_q.pop_front();
      if (burst.record) take_record(h.record_of(burst));
      else take_block(burst);
    end
  end

  // ------------------------------------------------------------------
  // Bursts at the ports, in issue order: the cycle each address was first
  // shown and taken, its length and address, and the cycle of its response

  longint unsigned issue_shown[$];
  longint unsigned issue_taken[$];
  int unsigned issue_beats[$];
  logic [39:0] issue_address[$];
  longint unsigned response_taken[$];
  longint unsigned address_first = 0;
  bit address_waiting = 0;

  always @(posedge h.clk) begin
    if (h.rst_n !== 1'b1) begin
      issue_shown.delete();
      issue_taken.delete();
      issue_beats.delete();
      issue_address.delete();
      response_taken.delete();
      address_waiting = 0;
    end else begin
      if (h.m_axi_awvalid === 1'b1 && !address_waiting) address_first = h.cycle;
      if (h.m_axi_awvalid === 1'b1 && h.m_axi_awready === 1'b1) begin
        issue_shown.push_back(address_first);
        issue_taken.push_back(h.cycle);
        issue_beats.push_back(h.m_axi_awlen + 1);
        issue_address.push_back(h.m_axi_awaddr);
      end
      address_waiting = h.m_axi_awvalid === 1'b1 && h.m_axi_awready !== 1'b1;
      if (h.m_axi_bvalid === 1'b1 && h.m_axi_bready === 1'b1) response_taken.push_back(h.cycle);
    end
  end

  // ------------------------------------------------------------------
  // Common steps

  task automatic request_test();
    h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
    $display("control: TEST written at cycle %0d, sensor frame %0d line %0d", h.cycle, h.sof_count,
             h.beat_line);
  endtask

  // The request must have been served; TEST_RUNNING may stay set until the
  // first sensor SOF after the test frame, because the drop of sensor beats
  // lasts until then
  task automatic wait_test_served(input int unsigned limit);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      h.read_status(status);
      polls++;
      if (polls > limit) begin
        tb_error($sformatf("STATUS %h: test request still pending", status));
        return;
      end
    end while (status[STATUS_TEST_PENDING]);
    $display("control: STATUS %h after the test frame", status);
  endtask

  task automatic check_test_idle(input string when);
    logic [31:0] status;
    h.read_status(status);
    if (status[STATUS_TEST_PENDING] || status[STATUS_TEST_RUNNING])
      tb_error($sformatf("STATUS %h: test request pending or running %s", status, when));
  endtask

  // ------------------------------------------------------------------
  // Known-answer test frame

  // Start-up as an integrator does it: START and TEST in one write, the test
  // frame first, then sensor frames
  task automatic test_kat_startup();
    logic [31:0] status;
    h.set_bus_load();
    h.program_block(0);
    h.apb.write(REG_CTRL, (32'd1 << CTRL_START) | (32'd1 << CTRL_TEST));
    $display("control: START and TEST written at cycle %0d", h.cycle);
    h.read_status(status);
    $display("control: STATUS %h after START and TEST", status);
    if (!status[STATUS_RUNNING]) tb_error($sformatf("STATUS %h: not running after START", status));
    if (!status[STATUS_TEST_PENDING] && !status[STATUS_TEST_RUNNING])
      tb_error($sformatf("STATUS %h: no test request pending or running", status));
    h.wait_records(1, RECORD_LIMIT);
    h.check_test_record(1'b0);
    wait_test_served(1000);
    h.check_no_faults("after the test frame");
    h.check_dropped(0);
    h.send(0);
    h.send(1);
    h.wait_records(3, RECORD_LIMIT);
    check_test_idle("after the sensor frames");
    h.check_no_faults("after the sensor frames");
    if (h.safety.rises != 0) tb_error("the fault pair rose");
  endtask

  // A test frame against a wrong EXPECT_Y, then clean sensor frames
  task automatic test_kat_wrong_expect();
    longint pair_cycle;
    longint unsigned record_cycle;
    h.set_bus_load();
    test_fault_count = 2;
    h.program_block(0);
    h.start();
    request_test();
    h.wait_records(1, RECORD_LIMIT);
    h.check_test_record(1'b1);
    h.wait_pair(1'b1, 2000);
    h.check_fault(FLT_TEST_FRAME_BIT);
    record_cycle = h.records_seen[1].aw_taken;
    pair_cycle   = h.first_rise_after(0);
    $display("latency: fault pair %0d cycles after the test frame's record address",
             pair_cycle - longint'(record_cycle));

    // The pair drops after the next clean frame
    h.send(0);
    h.wait_records(2, RECORD_LIMIT);
    h.wait_pair_clear(2000);
    h.send(1);
    h.wait_records(3, RECORD_LIMIT);
    h.check_faults_exactly(32'd1 << FLT_TEST_FRAME_BIT, "after the clean frames");
    h.clear_faults();
    h.check_no_faults("after the clear");
    if (h.safety.rises != 1) tb_error($sformatf("the fault pair rose %0d times", h.safety.rises));
  endtask

  // A request during a sensor frame: the test frame replaces the next sensor
  // frame and sensor frames resume at the SOF after it
  task automatic test_kat_streaming();
    logic [31:0] status;
    longint unsigned running_cycle;
    longint unsigned finished_cycle;
    int unsigned running_sof;
    int unsigned finished_sof;
    h.set_bus_load();
    h.sensor.frame_blank_lines = 20;
    h.bring_up(0);
    fork
      begin
        for (int unsigned frame = 0; frame < 4; frame++) h.send(frame);
      end
      begin
        wait (h.sof_count == 1 && h.beat_line == 4);
        request_test();
        h.read_status(status);
        if (!status[STATUS_TEST_PENDING])
          tb_error($sformatf("STATUS %h: TEST not pending while a frame is in flight", status));

        // Follow the test frame from the host
        do h.read_status(status); while (!status[STATUS_TEST_RUNNING]);
        running_cycle = h.cycle;
        running_sof   = h.sof_count;
        do h.read_status(status); while (status[STATUS_TEST_RUNNING]);
        finished_cycle = h.cycle;
        finished_sof   = h.sof_count;
        $display(
            "control: TEST_RUNNING from cycle %0d (after sensor SOF %0d) to %0d (after SOF %0d)",
            running_cycle, running_sof, finished_cycle, finished_sof);

        // The expected drop count holds only if the test frame starts before
        // the SOF of sensor frame 1
        if (running_sof != 1)
          tb_error($sformatf("the test frame started after sensor SOF %0d", running_sof));
      end
    join
    h.wait_records(4, RECORD_LIMIT);
    check_test_idle("after the sensor frames resumed");
    h.check_dropped(h.param("dropped"));
    h.check_no_faults("after the streamed frames");
    if (h.safety.rises != 0) tb_error("the fault pair rose");
  endtask

  // A sensor frame, then a test frame of the set's pattern, so that the
  // pattern is checked apart from the first grant after a commit
  task automatic test_kat_pattern();
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    request_test();
    h.wait_records(2, RECORD_LIMIT);
    h.check_test_record(1'b0);
    wait_test_served(1000);
    h.check_no_faults("after the test frame");
    h.check_dropped(0);
  endtask

  // TEST before any commit ends in PSLVERR, and STOP cancels a pending request
  task automatic test_kat_request_rules();
    logic [31:0] status;
    h.set_bus_load();
    h.reset_block(16);
    h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    h.apb.expect_error(1'b1, REG_CTRL, 32'd1 << CTRL_TEST, 4'hF);
    h.apb.expect_error(1'b1, REG_CTRL, (32'd1 << CTRL_START) | (32'd1 << CTRL_TEST), 4'hF);
    h.read_status(status);
    $display("control: STATUS %h after the refused requests", status);
    if (status[STATUS_TEST_PENDING] || status[STATUS_TEST_RUNNING] || status[STATUS_RUNNING])
      tb_error($sformatf("STATUS %h: a refused request took effect", status));

    h.load_registers(0);
    h.commit();
    h.apb.write(REG_IRQ_ENABLE, 32'h1F);
    h.start();
    fork
      h.send(0);
      begin
        wait (h.sof_count == 1 && h.beat_line == 4);
        request_test();
        h.read_status(status);
        if (!status[STATUS_TEST_PENDING])
          tb_error($sformatf("STATUS %h: TEST not pending while a frame is in flight", status));
        wait (h.beat_line == 8);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_STOP);
        h.read_status(status);
        $display("control: STOP written at cycle %0d, STATUS %h", h.cycle, status);
        if (status[STATUS_TEST_PENDING] || status[STATUS_TEST_RUNNING])
          tb_error($sformatf("STATUS %h: STOP did not cancel the test request", status));
      end
    join
    h.wait_records(1, RECORD_LIMIT);
    h.wait_status(STATUS_RUNNING, 1'b0, 2000);

    // No test frame may follow the next START
    h.start();
    h.wait_cycles(3000);
    if (h.scoreboard.records != 1)
      tb_error($sformatf("%0d records after the second START", h.scoreboard.records));
    h.read_status(status);
    if (status[STATUS_TEST_PENDING] || status[STATUS_TEST_RUNNING])
      tb_error($sformatf("STATUS %h: test request after the second START", status));
    h.send(1);
    h.wait_records(2, RECORD_LIMIT);
    h.check_dropped(0);
    h.check_no_faults("after the frames");
  endtask

  // ------------------------------------------------------------------
  // Fault campaign

  int target;
  bit double_flip;
  string target_kind;

  // A flip that raises no fault holds the pair low from its arming
  task automatic arm();
    bit raises;
    raises = h.params.exists("raises") ? h.param("raises") != 0 : double_flip;
    h.arm_injection(double_flip ? KIND_DOUBLE : KIND_SINGLE, target, h.param("flip_bit"));
    if (!raises) h.safety.expect_low();
    $display("inject: target %0d %s flip of bit %0d armed at cycle %0d, sensor frame %0d line %0d",
             target, target_kind, h.param("flip_bit"), h.cycle, h.sof_count, h.beat_line);
  endtask

  task automatic check_applied();
    logic [31:0] inj;
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the flip was never applied", inj));
    else $display("inject: INJ_CTRL %h, flip applied", inj);
  endtask

  // Print and check the pair latency against the documented read window
  task automatic report_latency(input longint unsigned reference, input longint unsigned armed,
                                input string what);
    longint rise;
    longint measured;
    int transit_min;
    int transit_max;
    transit_min = h.param("transit_min");
    transit_max = h.param("transit_max");
    rise = h.first_rise_after(armed);
    if (rise < 0) begin
      tb_error($sformatf("latency: target %0d, the fault pair never rose", target));
      return;
    end
    measured = rise - longint'(reference);
    $display(
        "latency: target %0d (%s), pair %0d cycles after the reference, read after %0d to %0d cycles, so %0d to %0d cycles from the read",
        target, what, measured, transit_min, transit_max, measured - transit_max,
        measured - transit_min);
    if (measured < 0)
      tb_error(
          $sformatf(
          "latency: target %0d, the pair rose %0d cycles before the reference", target, -measured));
    else if (measured - transit_max > longint'(PAIR_LIMIT))
      tb_error($sformatf(
               "latency: target %0d, pair %0d cycles after the latest documented read",
               target,
               measured - transit_max
               ));
  endtask

  // Send frame 2 and arm the flip a set delay into one of its lines
  task automatic send_and_arm(input int unsigned arm_line, output longint unsigned armed);
    longint unsigned armed_at;
    fork
      h.send(1);
      begin
        wait (h.sof_count == 2 && h.beat_line == arm_line);
        h.wait_cycles(h.param("arm_delay"));
        arm();
        armed_at = h.cycle;
      end
    join
    armed = armed_at;
  endtask

  // Targets 3 to 14: a flip in frame 1, recovery, frames 2 and 3
  task automatic test_inject_pipeline();
    logic [31:0] corrected_before;
    logic [31:0] corrected_after;
    longint unsigned armed;
    int unsigned record_sum;
    int unsigned arm_line;
    bit moved;
    bit readout;
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    moved = h.params.exists("moved_stats");
    readout = h.params.exists("hist_word");
    if (readout) moved_block_base = 40'(h.param("moved_stats_lo"));
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    if (moved) begin
      h.load_registers(1);
      h.commit();
    end
    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();
    if (!readout) begin
      reference_sof  = 2;
      reference_line = h.param("ref_line");
      reference_pair = h.param("ref_pair");
    end
    if (!double_flip) free_corrected_from = 2;

    // Table targets take the flip at the next commit
    if (target == SHADING_ACTIVE || target == GAMMA_ACTIVE) begin
      arm();
      armed = h.cycle;
      h.commit();
      check_applied();
      h.send(1);
    end else begin
      // Read the line ahead of the wait. Verilator waits on a function call
      // inside && as on a temporary, which never changes.
      arm_line = h.param("arm_line");
      send_and_arm(arm_line, armed);
    end
    h.wait_records(2, RECORD_LIMIT);
    check_applied();
    if (!readout && !reference_seen) tb_error("the reference beat was never sent");
    if (moved) begin
      h.load_registers(0);
      h.commit();
    end

    if (double_flip) begin
      if (readout) readout_latency(armed);
      else
        report_latency(reference_cycle, armed, $sformatf(
                       "frame 1 line %0d pair %0d", reference_line, reference_pair));
      h.check_fault(h.param("fault_bit"));
      h.send(2);
      h.wait_records(3, RECORD_LIMIT);
      h.wait_pair_clear(2000);
      h.send(3);
      h.wait_records(4, RECORD_LIMIT);
      h.wait_status(STATUS_RECOVERING, 1'b0, 100);
      h.check_faults_exactly(32'd1 << h.param("fault_bit"), "after the recovery");
      h.clear_faults();
      h.check_no_faults("after the clear");
      if (h.rises_after(armed) != 1)
        tb_error($sformatf("the fault pair rose %0d times after the flip", h.rises_after(armed)));
    end else begin
      h.send(2);
      h.wait_records(3, RECORD_LIMIT);
      h.apb.read(REG_CORR_COUNT, corrected_after);
      record_sum = 0;
      for (int unsigned count = 2; count <= 3; count++)
      if (h.records_seen.exists(count)) record_sum += h.records_seen[count].words[4];
      $display("corrected: CORR_COUNT %0d before, %0d after; records of frames 2 and 3 count %0d",
               corrected_before, corrected_after, record_sum);
      if (corrected_after == corrected_before) tb_error("CORR_COUNT did not count the flip");
      if (!h.records_seen.exists(2) || h.records_seen[2].words[4] == 0)
        tb_error("the record of the frame with the flip counts no corrected error");
      if (record_sum > corrected_after - corrected_before)
        tb_error($sformatf(
                 "the records count %0d corrections, CORR_COUNT only %0d",
                 record_sum,
                 corrected_after - corrected_before
                 ));
      h.check_no_faults("after a corrected flip");
      if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");

      // Idle past the monitor's detection limit, then run one more frame
      if (h.params.exists("hold")) begin
        $display("campaign: idle for %0d cycles", h.param("hold"));
        h.wait_cycles(h.param("hold"));
        h.send(3);
        h.wait_records(4, RECORD_LIMIT);
        h.check_no_faults("after the idle time");
        $display("safety: pair checked low for %0d cycles after the flip", h.safety.held_cycles);
        if (h.cycle - armed <= h.safety.GIVE_UP)
          tb_error($sformatf("the test ended %0d cycles after the flip", h.cycle - armed));
      end
    end
  endtask

  // ------------------------------------------------------------------
  // DMA queues and the histogram bank

  task automatic hold_bus();
    h.mem.aw_drop_percent = 100;
    h.mem.w_drop_percent  = 100;
    $display("memory: AWREADY and WREADY held low from cycle %0d", h.cycle);
  endtask

  task automatic release_bus();
    $display("memory: released at cycle %0d, sensor frame %0d line %0d", h.cycle, h.sof_count,
             h.beat_line);
    h.set_bus_load();
  endtask

  // Commit set A with its own statistics base or with the moved one
  task automatic move_block(input bit moved);
    h.apb.write(REG_STATS_BASE_LO, moved ? h.param("moved_stats_lo") : h.param("stats_base_lo"));
    h.commit();
  endtask

  task automatic wait_granted(input logic [31:0] count);
    logic [31:0] value;
    longint unsigned started;
    started = h.cycle;
    do begin
      h.apb.read(REG_FRAME_COUNT, value);
      if (h.cycle - started > RECORD_LIMIT) $fatal(1, "frame %0d was never granted", count);
    end while (value < count);
    $display("control: frame %0d granted by cycle %0d", count, h.cycle);
  endtask

  // Index of the first burst shown on AW after a cycle
  function automatic int first_shown_after(input longint unsigned from);
    foreach (issue_shown[index]) if (issue_shown[index] > from) return index;
    return issue_shown.size();
  endfunction

  function automatic void print_latency(input string what, input longint measured);
    $display(
        "latency: target %0d (%s), pair %0d cycles after the reference, read after 0 to 0 cycles, so %0d to %0d cycles from the read",
        target, what, measured, measured, measured);
    if (measured < 0)
      tb_error($sformatf(
               "latency: target %0d, the pair rose %0d cycles before %s", target, -measured, what));
    else if (measured > longint'(PAIR_LIMIT))
      tb_error($sformatf("latency: target %0d, pair %0d cycles after %s", target, measured, what));
  endfunction

  // Cycle of the last beat of every sensor line, by SOF number and line
  longint unsigned line_end[int unsigned];

  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1 && h.s_axis_tvalid === 1'b1 && h.s_axis_tlast === 1'b1)
      line_end[(h.s_axis_tuser?h.sof_count+1 : h.sof_count)*4096+h.beat_line] = h.cycle;
  end

  // A plane burst of frame 2 is closed, and so granted, at the earliest when
  // the last pair of its colour row has left the colour unit: row r of Y, or
  // row 2r + 1 for UV row r
  function automatic longint burst_closed(input int unsigned index);
    int unsigned row;
    int unsigned key;
    for (int uv = 0; uv < 2; uv++) begin
      if (!in_plane(issue_address[index], uv[0])) continue;
      row = int'((issue_address[index] - h.scoreboard.plane_base(1, uv[0])) /
                 h.scoreboard.plane_stride(1, uv[0]));
      key = 2 * 4096 + h.param("color_rows") + (uv == 0 ? row : 2 * row + 1);
      if (line_end.exists(key)) return longint'(line_end[key]) + h.param("close_transit");
    end
    return -1;
  endfunction

  // Whether an address lies in the Y (0) or UV (1) plane of frame 2
  function automatic bit in_plane(input logic [39:0] addr, input bit uv);
    logic [39:0] base;
    base = h.scoreboard.plane_base(1, uv);
    return addr >= base && addr < base + 40'(h.scoreboard.plane_rows(
        1, uv
    ) * h.scoreboard.plane_stride(
        1, uv
    ));
  endfunction

  // The earliest port event after which the flipped entry can be read: its
  // own response for the response order queue, and its grant for the W
  // order queue and the ledger. A burst queue entry is read no earlier than
  // the grant of the entry ahead of it, the plane's last burst shown before
  // the rise. A grant waits for the address taken two bursts before it,
  // because the AW slice holds two, and for the closing of the burst's own
  // data.
  task automatic queue_latency(input longint unsigned armed, input int unsigned flipped);
    longint rise;
    longint reference;
    int ahead;
    rise = h.first_rise_after(armed);
    if (rise < 0) begin
      tb_error($sformatf("latency: target %0d, the fault pair never rose", target));
      return;
    end
    $display("latency: burst %0d is the first issued after the arming", flipped);
    case (target)
      RESPONSE_ORDER_QUEUE: begin
        if (flipped >= response_taken.size()) begin
          tb_error($sformatf("latency: burst %0d was never answered", flipped));
          return;
        end
        print_latency("response of the first burst issued after the arming",
                      rise - longint'(response_taken[flipped]));
      end
      W_ORDER_QUEUE, LEDGER: begin
        if (flipped >= issue_address.size()) begin
          tb_error($sformatf("latency: burst %0d was never issued", flipped));
          return;
        end
        reference = longint'(armed);
        if (flipped >= SLICE_DEPTH && longint'(issue_taken[flipped-SLICE_DEPTH]) + 1 > reference)
          reference = longint'(issue_taken[flipped-SLICE_DEPTH]) + 1;
        if (burst_closed(flipped) > reference) reference = burst_closed(flipped);
        $display("latency: burst %0d at %h, its entry read at the earliest at cycle %0d", flipped,
                 issue_address[flipped], reference);
        print_latency("the earliest read of the flipped entry", rise - reference);
      end
      default: begin
        ahead = -1;
        foreach (issue_shown[index])
        if (longint'(issue_shown[index]) <= rise && in_plane(
                issue_address[index], target == UV_BURST_QUEUE
            ))
          ahead = index;
        if (ahead < int'(SLICE_DEPTH)) begin
          tb_error($sformatf("latency: target %0d, no burst of the plane ahead of the flip", target
                   ));
          return;
        end
        if (!reference_seen) begin
          tb_error("latency: the sensor beat that closes the flipped burst was never sent");
          return;
        end
        reference = longint'(issue_taken[ahead-SLICE_DEPTH]) + 1;
        $display(
            "latency: burst %0d at %h is the plane's last before the rise, granted at the earliest at cycle %0d",
            ahead, issue_address[ahead], reference);
        if (longint'(reference_cycle) + h.param("close_transit") > reference) begin
          reference = longint'(reference_cycle) + h.param("close_transit");
          $display("latency: the flipped burst closes at the earliest at cycle %0d", reference);
        end
        print_latency("the earliest read of the flipped entry", rise - reference);
      end
    endcase
  endtask

  // Bursts other than records shown after the rise can only be those that
  // waited in the AW slice
  task automatic check_late_bursts(input longint unsigned armed);
    longint rise;
    int unsigned late;
    rise = h.first_rise_after(armed);
    if (rise < 0) return;
    late = 0;
    foreach (issue_shown[index])
      if (longint'(issue_shown[index]) > rise && issue_beats[index] != RECORD_BEATS) late++;
    $display("watch: %0d data bursts shown after the pair rose", late);
    if (late > SLICE_DEPTH)
      tb_error($sformatf(
               "%0d data bursts shown after the pair rose, at most %0d can wait in the AW slice",
               late,
               SLICE_DEPTH
               ));
  endtask

  // Frames after the flip, each sent once the one before is recorded
  task automatic run_frames_after(input int unsigned first, input int unsigned frames,
                                  input bit raised);
    for (int unsigned index = first; index < frames; index++) begin
      h.send(index);
      h.wait_records(index + 1, RECORD_LIMIT);
      if (raised && index == first) h.wait_pair_clear(2000);
    end
  endtask

  task automatic check_recovered(input longint unsigned armed);
    h.wait_status(STATUS_RECOVERING, 1'b0, 100);
    h.check_faults_exactly(32'd1 << FLT_ECC_DATA_BIT, "after the recovery");
    h.clear_faults();
    h.check_no_faults("after the clear");
    if (h.rises_after(armed) != 1)
      tb_error($sformatf("the fault pair rose %0d times after the flip", h.rises_after(armed)));
  endtask

  task automatic check_one_correction(input logic [31:0] start_count);
    logic [31:0] after;
    h.apb.read(REG_CORR_COUNT, after);
    $display("corrected: CORR_COUNT %0d before, %0d after", start_count, after);
    if (after - start_count != 1)
      tb_error($sformatf("CORR_COUNT rose by %0d for one corrected entry", after - start_count));
    h.check_no_faults("after a corrected flip");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");
  endtask

  // Targets 15 to 18 and 20: a flip in frame 2 in flight, or with frames 2
  // and 3 held in the DMA
  task automatic test_inject_queue();
    logic [31:0] corrected_before;
    longint unsigned armed;
    int unsigned hold_count;
    int unsigned flipped;
    int unsigned arm_line;
    int unsigned release_line;
    int unsigned recorded;
    bit held;
    bit raised;
    held = h.param("held") != 0;
    raised = h.param("raises") != 0;
    arm_line = h.param("arm_line");
    release_line = h.param("release_line");
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    moved_block_base = 40'(h.param("moved_stats_lo"));
    if (h.params.exists("close_sof")) begin
      reference_sof  = h.param("close_sof");
      reference_line = h.param("close_line");
      reference_pair = h.param("close_pair");
    end
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    move_block(1'b1);
    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();

    if (held) begin
      // Frame 2 fills the DMA, frame 3 is granted behind it, and the flip is
      // armed before frame 3's first burst closes
      hold_bus();
      hold_count = issue_taken.size();
      fork
        begin
          h.send(1);
          h.send(2);
        end
        begin
          wait (h.sof_count == 2 && h.beat_line == h.sensor.height);
          move_block(1'b0);
          wait (h.sof_count == 3);
          wait_granted(3);
          arm();
          armed = h.cycle;
          wait (h.sof_count == 3 && h.beat_line == release_line);
          if (h.scoreboard.records != 1)
            tb_error($sformatf("%0d records while the bus was held", h.scoreboard.records));
          release_bus();
        end
      join
      flipped  = hold_count + SLICE_DEPTH;
      recorded = 3;
    end else begin
      send_and_arm(arm_line, armed);
      flipped  = first_shown_after(armed);
      recorded = 2;
    end
    h.wait_records(recorded, RECORD_LIMIT);
    check_applied();
    if (!held) move_block(1'b0);

    if (raised) begin
      queue_latency(armed, flipped);
      check_late_bursts(armed);
      h.check_fault(FLT_ECC_DATA_BIT);
      run_frames_after(recorded, h.param("frames"), 1'b1);
      check_recovered(armed);
    end else begin
      run_frames_after(recorded, h.param("frames"), 1'b0);
      check_one_correction(corrected_before);
    end
    h.check_bursts_complete("at the end");
  endtask

  // A histogram word is read when the word 32 ahead of it has left the
  // statistics FIFO, so at the earliest when that word was taken on W
  task automatic readout_latency(input longint unsigned armed);
    longint rise;
    int unsigned word;
    int unsigned ahead;
    word  = h.param("hist_word");
    ahead = word - STATS_FIFO_WORDS;
    rise  = h.first_rise_after(armed);
    if (rise < 0) begin
      tb_error($sformatf("latency: target %0d, the fault pair never rose", target));
      return;
    end
    $display("watch: %0d words of the block written, the flipped word is block word %0d",
             block_word_taken.num(), word);
    if (!block_word_taken.exists(ahead)) begin
      tb_error($sformatf(
               "latency: block word %0d, 32 ahead of the flipped word, was never written", ahead));
      return;
    end
    print_latency($sformatf("block word %0d taken on W", ahead),
                  rise - longint'(block_word_taken[ahead]));
  endtask

  // Target 19: a bin of frame 2 found at its next update or at the move
  task automatic test_inject_histogram();
    longint unsigned armed;
    bit move;
    move = h.param("move") != 0;
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    moved_block_base = 40'(h.param("moved_stats_lo"));
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    move_block(1'b1);
    h.rise_cycles.delete();
    reference_sof  = 2;
    reference_line = h.param("ref_line");
    reference_pair = h.param("ref_pair");

    // The first pixel of frame 2 takes the flip
    arm();
    armed = h.cycle;
    h.send(1);
    h.wait_records(2, RECORD_LIMIT);
    check_applied();
    move_block(1'b0);
    if (!reference_seen) tb_error("the reference beat was never sent");
    report_latency(reference_cycle, armed, $sformatf(
                   "%s of bin %0d, from frame 1 line %0d pair %0d",
                   move ? "move check" : "update",
                   h.param(
                       "hist_bin"
                   ),
                   reference_line,
                   reference_pair
                   ));

    // A frame that fails a bin check is aborted before its bank is shown
    $display("watch: %0d words of the faulted frame's block written", block_word_taken.num());
    if (block_word_taken.num() != 0)
      tb_error(
          $sformatf(
          "%0d words of the block were written after a failed bin check", block_word_taken.num()));
    check_late_bursts(armed);
    h.check_fault(FLT_ECC_DATA_BIT);
    run_frames_after(2, 4, 1'b1);
    check_recovered(armed);
    h.check_bursts_complete("at the end");
  endtask

  // Targets 0 to 2: a flip in a staging word of the next set
  task automatic test_inject_staging();
    logic [15:0] word;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] irqs;
    logic [31:0] corrected_before;
    logic [31:0] corrected_after;
    longint unsigned written;
    int unsigned walk;
    word = 16'(h.param("word"));
    walk = h.param("transit_max");
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    h.load_registers(1);
    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();

    // Rewrite one word of the staged set behind the arming
    h.apb.read(word, value);
    arm();
    h.apb.write(word, value);
    written = h.cycle;
    $display("inject: word %h rewritten with %h at cycle %0d", word, value, written);
    check_applied();

    // The scrubber must have found the word within the specification's bound
    // from the write, so nothing depends on where it happened to be
    if (!double_flip) begin
      h.wait_until(written + walk);
      h.apb.read(REG_CORR_COUNT, corrected_after);
      $display("corrected: CORR_COUNT %0d before, %0d %0d cycles after the write",
               corrected_before, corrected_after, walk);
      if (corrected_after - corrected_before != 1)
        tb_error($sformatf(
                 "CORR_COUNT rose by %0d for one corrected staging word",
                 corrected_after - corrected_before
                 ));
      h.check_no_faults("after a corrected staging word");
      scrubbed_frame = 2;
      h.commit();
      h.send(1);
      h.wait_records(2, RECORD_LIMIT);
      h.check_no_faults("after the new set");
      if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");
      return;
    end

    // The scrubber finds the word; the commit is then cancelled
    h.wait_pair(1'b1, walk + 2 * PAIR_LIMIT);
    h.wait_cycles(1);
    report_latency(written, written, $sformatf("APB write of word %h", word));
    h.check_fault(h.param("fault_bit"));
    h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
    h.wait_status(STATUS_BUSY, 1'b0, 200000);
    h.read_status(status);
    h.apb.read(REG_IRQ_STATUS, irqs);
    $display("registers: commit ended at cycle %0d, STATUS %h IRQ_STATUS %h", h.cycle, status,
             irqs);
    if (!status[STATUS_COMMIT_FAILED]) tb_error("commit: STATUS.COMMIT_FAILED not set");
    if (!irqs[IRQ_COMMIT_FAILED]) tb_error("commit: IRQ_STATUS.COMMIT_FAILED not set");

    // Rewrite the word, run a frame of the old set, then commit the new one
    h.apb.write(word, value);
    h.wait_cycles(walk + 200);
    h.clear_faults();
    h.send(1);
    h.wait_records(2, RECORD_LIMIT);
    h.wait_pair_clear(2000);
    h.commit();
    h.read_status(status);
    if (status[STATUS_COMMIT_FAILED]) tb_error("commit: COMMIT_FAILED kept by a clean commit");
    h.send(2);
    h.wait_records(3, RECORD_LIMIT);
    h.check_no_faults("after the new set");
  endtask

  // ------------------------------------------------------------------
  // Frame counter upsets at a grant

  // The grant is timed from the ports. With the pipeline idle a frame is
  // granted a fixed number of cycles after its SOF, and the grant shows as
  // FRAME_COUNT moving in the next cycle. A direct register read returns the
  // value of the cycle before its completing cycle, so each read bounds the
  // first cycle that shows the new count. Back-to-back reads come four cycles
  // apart, and four frames polled in each phase fix that cycle.
  localparam int unsigned READ_PERIOD = 4;
  int count_shown_low = 0;
  int count_shown_high = 1 << 20;
  longint unsigned write_cycles = 0;

  task automatic poll_count_step(input logic [31:0] count, input longint unsigned sof,
                                 input int unsigned phase);
    logic [31:0] value;
    h.wait_cycles(phase % READ_PERIOD);
    forever begin
      h.apb.read(REG_FRAME_COUNT, value);
      if (value >= count) break;
      if (int'(h.cycle - sof) > count_shown_low) count_shown_low = int'(h.cycle - sof);
      if (h.cycle - sof > RECORD_LIMIT) $fatal(1, "frame %0d was never granted", count);
    end
    if (int'(h.cycle - sof) - 1 < count_shown_high) count_shown_high = int'(h.cycle - sof) - 1;
    $display("grant: FRAME_COUNT shows %0d from %0d to %0d cycles after the SOF", count,
             count_shown_low, count_shown_high);
    if (count_shown_low > count_shown_high)
      tb_error("grant: the grant does not come at a fixed delay from the SOF");
  endtask

  // Send a frame and either time its grant or complete a counter upset
  // write at its grant. Called right after a clock edge, so the SOF is
  // sampled at the next edge and the write can be started before it.
  task automatic send_timed(input int unsigned frame, input logic [31:0] count,
                            input int unsigned phase, input bit upset, input int unsigned target,
                            input int unsigned flip_bit, input int offset);
    int unsigned sofs;
    longint unsigned sof;
    longint unsigned complete;
    sofs = h.sof_count;
    sof  = h.cycle + 1;
    if (upset && count_shown_low != count_shown_high)
      $fatal(
          1,
          "grant: not timed, FRAME_COUNT shows the new count %0d to %0d cycles after the SOF",
          count_shown_low,
          count_shown_high
      );
    fork
      h.send(frame);
      begin
        if (!upset) begin
          wait (h.sof_count == sofs + 1);
          poll_count_step(count, sof, phase);
        end else begin
          // Complete the write 'offset' cycles after the grant
          complete = sof + longint'(count_shown_low - 1 + offset);
          while (h.cycle + write_cycles < complete) @(posedge h.clk);
          h.arm_injection(KIND_COUNTER, target, flip_bit);
          $display(
              "inject: copy %s bit %0d, write completed at cycle %0d, %0d after the SOF of frame %0d and %0d after its grant",
              target == 0 ? "A" : "B", flip_bit, h.cycle, h.cycle - sof, count, offset);
          if (h.cycle != complete)
            tb_error($sformatf("inject: write completed at cycle %0d, not %0d", h.cycle, complete));
        end
      end
    join
    if (h.sof_cycle[sofs] != sof)
      tb_error($sformatf("sensor: SOF at cycle %0d, not %0d", h.sof_cycle[sofs], sof));
  endtask

  task automatic test_counter_at_grant();
    logic [31:0] inj;
    int unsigned slot;
    int unsigned upset;
    int unsigned calibration;
    int unsigned count;
    int unsigned target;
    int unsigned flip_bit;
    int offset;
    bit after_upset;
    bit due;
    h.set_bus_load();
    h.sensor.frame_blank_cycles = h.param("blanking");
    calibration = h.param("calibration");

    // Time a write and the grant, in frames polled in every phase
    h.bring_up(0);
    @(posedge h.clk);
    write_cycles = h.cycle;
    h.apb.write(REG_IRQ_ENABLE, 32'h1F);
    write_cycles = h.cycle - write_cycles;
    $display("apb: a direct register write completes %0d cycles after it is started", write_cycles);
    for (int frame = 0; frame < int'(calibration); frame++) begin
      if (frame != 0) h.wait_cycles(h.param("sof_idle"));
      send_timed(frame, frame + 1, frame, 0, 0, 0, 0);
      h.wait_records(frame + 1, RECORD_LIMIT);
    end
    slot = calibration;

    for (int round = 0; round < h.param("rounds"); round++) begin
      $display("campaign: round %0d from reset at cycle %0d", round, h.cycle);
      h.bring_up(0);
      upset = 0;
      after_upset = 0;
      for (int frame = 0; frame < h.param($sformatf("frames_%0d", round)); frame++) begin
        count = frame + 1;
        if (frame != 0) h.wait_cycles(h.param("sof_idle"));
        // Upset this frame's grant, or time the grant once more
        due = 0;
        if (upset < h.param($sformatf("upsets_%0d", round)))
          due = count == h.param($sformatf("count_%0d_%0d", round, upset));
        if (due) begin
          target   = h.param($sformatf("target_%0d_%0d", round, upset));
          flip_bit = h.param($sformatf("bit_%0d_%0d", round, upset));
          if (target == 0) begin
            flipped_slot  = slot;
            flipped_count = count ^ (32'd1 << flip_bit);
          end
          offset = h.param($sformatf("offset_%0d_%0d", round, upset));
          send_timed(frame, count, 0, 1, target, flip_bit, offset);

          // The upset aborts the granted frame and starts a recovery
          h.wait_records(slot + 1, RECORD_LIMIT);
          h.apb.read(REG_INJ_CTRL, inj);
          if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the upset was never applied", inj));
          h.check_status_bit(REC_RECOVERY, 1'b1);
          h.check_faults_exactly(32'd1 << FLT_COUNTER_BIT, $sformatf(
                                 "after the upset at frame %0d", count));
          if (h.fault_p !== 1'b1) tb_error("the fault pair is not at fault after the upset");
          h.wait_status(STATUS_RECOVERING, 1'b0, 2000);
          h.clear_faults();
          flipped_slot = -1;
          upset++;
          after_upset = 1;
        end else begin
          send_timed(frame, count, frame, 0, 0, 0, 0);
          h.wait_records(slot + 1, RECORD_LIMIT);
          if (after_upset) h.wait_pair_clear(2000);
          h.check_no_faults($sformatf("after frame %0d", count));
          after_upset = 0;
        end
        slot++;
      end
    end
  endtask

  // ------------------------------------------------------------------

  initial begin
    h.watch_writes = 1;
    h.begin_test();
    h.load_params("campaign.txt");
    if (h.test_name.substr(0, 5) == "inject") begin
      target = h.param("target");
      double_flip = h.param("double") != 0;
      target_kind = double_flip ? "double" : "single";
      $display("campaign: target %0d, %s flip", target, target_kind);
      if (target <= 2) test_inject_staging();
      else if (target >= Y_BURST_QUEUE && target <= RESPONSE_ORDER_QUEUE) test_inject_queue();
      else if (target == LEDGER) test_inject_queue();
      else if (target == HISTOGRAM_BANK) test_inject_histogram();
      else test_inject_pipeline();
    end else begin
      case (h.test_name)
        "kat_startup": test_kat_startup();
        "kat_wrong_expect": test_kat_wrong_expect();
        "kat_streaming": test_kat_streaming();
        "kat_pattern": test_kat_pattern();
        "kat_request_rules": test_kat_request_rules();
        "counter_upset_at_grant", "counter_a_at_grant_tone": test_counter_at_grant();
        default: $fatal(1, "unknown test %s", h.test_name);
      endcase
    end
    h.end_test();
  end

endmodule
