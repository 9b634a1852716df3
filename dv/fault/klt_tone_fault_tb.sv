// Tone mapping fault testbench

`timescale 1ns / 1ps

module klt_tone_fault_tb;
  import klt_tb_pkg::*;

  localparam int unsigned PAIR_LIMIT = 16;
  localparam int unsigned CLEAR_LIMIT = 4000;
  localparam int unsigned RECOVERY_POLLS = 100;
  localparam int unsigned KIND_TIMEOUT = 3;
  localparam int unsigned MAX_PATHS = 64;
  localparam int unsigned MAX_FRAMES = 16;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_PROGRESS_BIT = 8;
  localparam string FILE_KINDS[4] = '{"rec", "y", "uv", "stats"};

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
  // Lineage paths of the generator. Each path gives, per expected frame,
  // whether it is aborted, whether it writes a statistics block and the
  // grid that maps it. The paths that disagree with a record are dropped,
  // and the expected files of a path that is left replace the frame's own
  // before its response reaches the scoreboard.

  int unsigned path_count = 0;
  int unsigned frame_slots = 0;
  int path_landing[MAX_PATHS];
  bit path_live[MAX_PATHS];
  bit path_aborted[MAX_PATHS][MAX_FRAMES];
  bit path_stats[MAX_PATHS][MAX_FRAMES];
  bit path_valid[MAX_PATHS][MAX_FRAMES];
  logic [23:0] path_frame[MAX_PATHS][MAX_FRAMES];
  bit lineage_failed = 0;
  int unsigned lineage_checked = 0;

  task automatic load_paths();
    string file_name;
    int file;
    int index;
    int landing;
    int aborted;
    int stats;
    int valid;
    logic [23:0] named;
    file_name = {h.vector_directory, "/paths.txt"};
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    frame_slots = h.scoreboard.slots;
    while ($fscanf(
        file, "%d %d", index, landing
    ) == 2) begin
      if (index != int'(path_count) || index >= int'(MAX_PATHS))
        $fatal(1, "%s: path %0d out of order", file_name, index);
      for (int slot = 0; slot < int'(frame_slots); slot++) begin
        if ($fscanf(file, " %d %d %d %h", aborted, stats, valid, named) != 4)
          $fatal(1, "%s: path %0d lists no frame %0d", file_name, index, slot);
        path_aborted[index][slot] = aborted != 0;
        path_stats[index][slot]   = stats != 0;
        path_valid[index][slot]   = valid != 0;
        path_frame[index][slot]   = named;
      end
      path_landing[index] = landing;
      path_live[index] = 1;
      path_count++;
    end
    $fclose(file);
    if (path_count == 0) $fatal(1, "%s lists no path", file_name);
    $display("lineage: %0d paths of %0d frames from the generator", path_count, frame_slots);
  endtask

  function automatic int first_live();
    for (int path = 0; path < int'(path_count); path++) if (path_live[path]) return path;
    return -1;
  endfunction

  // The scoreboard reads each frame's expected files when its record comes
  // in. They are copied from the path into a folder of this run, because
  // the vector folder is shared with other runs of the same test.
  string run_directory;

  task automatic make_run_directory();
    string name;
    name = h.vector_directory;
    for (int index = name.len() - 1; index >= 0; index--)
      if (name[index] == "/") begin
        name = name.substr(index + 1, name.len() - 1);
        break;
      end
    run_directory = $sformatf("build/tone_fault_run/%s_%0d", name, h.seed);
    if ($system({"rm -rf ", run_directory, " && mkdir -p ", run_directory}) != 0)
      $fatal(1, "cannot make %s", run_directory);
    h.scoreboard.directory = run_directory;
    for (int slot = 0; slot < int'(frame_slots); slot++) use_path(0, slot);
    $display("lineage: expected files of this run in %s", run_directory);
  endtask

  // A file that the path does not hold is written empty, so that nothing of
  // another path is left behind
  function automatic void copy_file(input string from, input string to);
    logic [31:0] values[$];
    int file;
    void'(read_hex(from, values));
    file = $fopen(to, "w");
    foreach (values[index]) $fwrite(file, "%02h\n", values[index][7:0]);
    $fclose(file);
  endfunction

  // Take the expected files of one frame from a path
  function automatic void use_path(input int path, input int slot);
    string source;
    source = $sformatf("%s/path_%0d", h.vector_directory, path);
    h.scoreboard.slot_aborted[slot] = path_aborted[path][slot];
    foreach (FILE_KINDS[kind])
    copy_file($sformatf("%s/%s_%0d.hex", source, FILE_KINDS[kind], slot), $sformatf(
              "%s/%s_%0d.hex", run_directory, FILE_KINDS[kind], slot));
  endfunction

  // Frames not yet recorded take the aborted flags of the first path left.
  // Paths that differ in which frame is aborted run without statistics, so
  // the statistics flags of expect.txt hold for every path.
  function automatic void apply_flags();
    int path;
    path = first_live();
    if (path < 0) return;
    for (int slot = 0; slot < int'(frame_slots); slot++) begin
      if (h.scoreboard.slot_recorded[slot]) continue;
      h.scoreboard.slot_aborted[slot] = path_aborted[path][slot];
      if (path_stats[path][slot] != (h.scoreboard.slot_stats[slot] != 0))
        tb_error($sformatf("path %0d changes the statistics flag of frame %0d", path, slot + 1));
    end
  endfunction

  // Keep the paths that agree with whether the flip armed for a bank was
  // taken by the pass of a frame. The hundreds of a landing give the frame
  // whose pass takes the single flip, the rest the one for the double flip.
  function automatic void take_landing(input int unsigned frame, input bit second,
                                       input bit applied);
    int unsigned left;
    int landing;
    left = 0;
    for (int path = 0; path < int'(path_count); path++) begin
      if (!path_live[path]) continue;
      landing = second ? path_landing[path] % 100 : path_landing[path] / 100;
      if ((landing == int'(frame)) != applied) path_live[path] = 0;
      else left++;
    end
    $display("lineage: the %s flip %s by the pass of frame %0d, %0d paths left",
             second ? "double" : "single", applied ? "taken" : "not taken", frame, left);
    if (left == 0) begin
      lineage_failed = 1;
      tb_error($sformatf(
               "the %s flip was %s by the pass of frame %0d, which no path allows",
               second ? "double" : "single",
               applied ? "taken" : "not taken",
               frame
               ));
    end
    apply_flags();
  endfunction

  function automatic void take_record(input record_t record);
    int slot;
    int path;
    bit valid;
    logic [23:0] named;
    int unsigned left;
    slot = h.expected_slot(record.words[0]);
    if (slot < 0 || lineage_failed) return;
    valid = record.words[1][klt_pkg::REC_GRID];
    named = record.words[1][31:klt_pkg::REC_GRID_FRAME_LSB];
    left  = 0;
    for (path = 0; path < int'(path_count); path++) begin
      if (!path_live[path]) continue;
      if (path_valid[path][slot] != valid || (valid && path_frame[path][slot] != named))
        path_live[path] = 0;
      else left++;
    end
    lineage_checked++;
    if (valid)
      $display(
          "lineage: frame %0d mapped with the grid of frame %0d, %0d paths left",
          record.words[0],
          named,
          left
      );
    else $display("lineage: frame %0d mapped with no grid, %0d paths left", record.words[0], left);
    if (left == 0) begin
      lineage_failed = 1;
      tb_error($sformatf(
               "record of frame %0d names %s, which the swap rule does not allow after the records before it",
               record.words[0],
               valid ? $sformatf(
                   "the grid of frame %0d", named
               ) : "no grid"
               ));
      return;
    end
    use_path(first_live(), slot);
  endfunction

  // Bus error placement: every frame writes at the same bases, so the error
  // is placed once the bursts of the frames before it have passed. It is
  // placed one edge after the last of them, because the memory model takes
  // that burst's beats at the same edge as the watch.
  logic [39:0] error_address = '0;
  int unsigned error_passes = 0;
  int unsigned error_seen = 0;
  bit error_due = 0;

  function automatic void take_burst(input watch_burst_t burst);
    if (error_address == '0 || error_address < burst.address.addr ||
        error_address >= burst.address.addr + 40'(burst.address.beats * BEAT_BYTES))
      return;
    error_seen++;
    if (error_seen == error_passes) error_due = 1;
  endfunction

  always @(posedge h.clk) begin
    if (error_due) begin
      error_due = 0;
      h.mem.inject_error(error_address, RESP_SLVERR);
      $display("slverr: placed at cycle %0d, sensor frame %0d line %0d", h.cycle, h.sof_count,
               h.beat_line);
    end
  end

  always @(h.written) begin
    watch_burst_t burst;
    while (h.written_q.size() != 0) begin
      burst = h.written_q.pop_front();
      if (burst.record) take_record(h.record_of(burst));
      else take_burst(burst);
    end
  end

  function automatic bit record_grid_valid(input logic [31:0] count);
    if (!h.records_seen.exists(count)) return 1'b0;
    return h.records_seen[count].words[1][klt_pkg::REC_GRID];
  endfunction

  // ------------------------------------------------------------------
  // Common steps

  // Frames from a first index, each sent once the one before is recorded
  task automatic run_frames(input int unsigned first, input int unsigned last);
    for (int unsigned index = first; index <= last; index++) begin
      h.send(index);
      h.wait_records(index + 1, RECORD_LIMIT);
    end
  endtask

  task automatic check_applied(input string what);
    logic [31:0] inj;
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the %s was never applied", inj, what));
    else $display("inject: INJ_CTRL %h, %s applied", inj, what);
  endtask

  task automatic read_armed(output bit armed);
    logic [31:0] inj;
    h.apb.read(REG_INJ_CTRL, inj);
    armed = inj[0];
  endtask

  task automatic arm(input int unsigned kind, input int unsigned target,
                     input int unsigned flip_bit, output longint unsigned armed);
    h.arm_injection(kind, target, flip_bit);
    armed = h.cycle;
    $display("inject: kind %0d target %0d bit %0d armed at cycle %0d, sensor frame %0d line %0d",
             kind, target, flip_bit, armed, h.sof_count, h.beat_line);
  endtask

  // An arming past the codeword ends in PSLVERR and leaves nothing armed
  task automatic check_refused(input int unsigned kind, input int unsigned target,
                               input int unsigned flip_bit);
    logic [31:0] inj;
    h.apb.expect_error(1'b1, REG_INJ_CTRL,
                       32'd1 | (32'(kind) << 1) | (32'(target) << 8) | (32'(flip_bit) << 16), 4'hF);
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h armed by a refused write", inj));
    else $display("inject: kind %0d target %0d bit %0d refused", kind, target, flip_bit);
  endtask

  // Send a frame and arm an injection a set delay after one of its lines
  task automatic send_and_arm(input int unsigned index, input int unsigned kind,
                              input int unsigned target, input int unsigned arm_line,
                              input int unsigned arm_delay, output longint unsigned armed);
    longint unsigned armed_at;
    fork
      h.send(index);
      begin
        wait (h.sof_count == index + 1 && h.beat_line == arm_line);
        h.wait_cycles(arm_delay);
        arm(kind, target, 0, armed_at);
      end
    join
    armed = armed_at;
  endtask

  task automatic check_rise(input longint unsigned from, input longint unsigned reference,
                            input string what, input int transit_min, input int transit_max);
    longint rise;
    longint measured;
    rise = h.first_rise_after(from);
    if (rise < 0) begin
      tb_error($sformatf("latency: the fault pair never rose after %s", what));
      return;
    end
    measured = rise - longint'(reference);
    $display(
        "latency: target %0d (%s), pair %0d cycles after the reference, read after %0d to %0d cycles, so %0d to %0d cycles from the read",
        h.param("target"), what, measured, transit_min, transit_max, measured - transit_max,
        measured - transit_min);
    if (measured < 0) tb_error($sformatf("latency: the pair rose %0d cycles early", -measured));
    else if (measured - transit_max > longint'(PAIR_LIMIT))
      tb_error($sformatf("latency: pair %0d cycles after the latest read", measured - transit_max));
  endtask

  task automatic check_corrections(input logic [31:0] start_count, input logic [31:0] count);
    logic [31:0] end_count;
    h.apb.read(REG_CORR_COUNT, end_count);
    $display(
        "corrected: CORR_COUNT %0d before, %0d after, %0d expected, record of frame %0d counts %0d",
        start_count, end_count, h.param("corrections"), count, h.records_seen.exists(count
        ) ? h.records_seen[count].words[4] : 0);
    if (end_count - start_count != h.param("corrections"))
      tb_error(
          $sformatf(
          "CORR_COUNT rose by %0d, expected %0d", end_count - start_count, h.param("corrections")));
  endtask

  task automatic finish_checks();
    h.check_faults_exactly(h.param("faults"), "at the end");
    h.clear_faults();
    h.check_no_faults("after the clear");
    h.check_bursts_complete("at the end");
    $display("lineage: %0d records checked against %0d paths, %0d left", lineage_checked,
             path_count, count_live());
  endtask

  function automatic int unsigned count_live();
    int unsigned left;
    left = 0;
    for (int path = 0; path < int'(path_count); path++) if (path_live[path]) left++;
    return left;
  endfunction

  // ------------------------------------------------------------------
  // SLVERR on the last burst of a plane of frame 2, with every frame sent
  // at the minimum blanking, so that with slow responses frame 3 is granted
  // before the error comes back

  longint unsigned error_response = 0;

  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1 && h.m_axi_bvalid === 1'b1 && h.m_axi_bready === 1'b1 &&
        h.m_axi_bresp[1] === 1'b1 && error_response == 0)
      error_response = h.cycle;
  end

  task automatic test_slverr();
    int unsigned frames;
    int unsigned error_slot;
    frames = h.param("frames");
    error_slot = h.param("error_slot");
    h.set_bus_load();
    h.mem.resp_latency = h.param("latency");
    h.sensor.line_blank = h.param("line_blank");
    h.sensor.frame_blank_cycles = h.param("frame_blank");
    $display("slverr: %s plane of frame %0d, %0d-cycle responses", h.param("uv") ? "UV" : "Y",
             error_slot + 1, h.mem.resp_latency);
    error_address = h.last_plane_byte(error_slot, h.param("uv") != 0);
    error_passes  = error_slot;
    h.bring_up(0);
    for (int unsigned index = 0; index < frames; index++) h.send(index);
    h.wait_records(frames, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    $display("slverr: answered at cycle %0d, SOF of frame %0d sent at cycle %0d, %s",
             error_response, error_slot + 2, h.sof_cycle[error_slot+1],
             error_response > h.sof_cycle[error_slot+1] ? "after it" : "before it");
    if (h.param("late") != 0 && error_response <= h.sof_cycle[error_slot+1])
      tb_error(
          "the error came back before the next frame's SOF, which a late response must follow");
    if (!h.records_seen.exists(
            error_slot + 1
        ) || !h.records_seen[error_slot+1].words[1][REC_BUS_ERROR])
      tb_error("the record of the frame with the error has no bus error bit");
    if (h.mem.error_q.size() != 0)
      tb_error($sformatf("slverr: %0d injected errors never hit a burst", h.mem.error_q.size()));
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // Double flips downstream of the tone unit, read in the last rows of
  // frames 2 and 4, one before and one after the tone pass has ended

  task automatic downstream_flip(input int unsigned slot, input int unsigned target,
                                 input int unsigned delay);
    longint unsigned armed;
    h.rise_cycles.delete();
    send_and_arm(slot, KIND_DOUBLE, target, h.param("arm_line"), delay, armed);
    h.wait_records(slot + 1, RECORD_LIMIT);
    check_applied($sformatf("double flip of target %0d", target));
    if (h.first_rise_after(armed) < 0) tb_error("the fault pair never rose");
    else
      $display(
          "downstream: target %0d, pair rose %0d cycles after the arming",
          target,
          h.first_rise_after(
              armed
          ) - longint'(armed)
      );
    h.check_fault(FLT_ECC_DATA_BIT);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
    h.send(slot + 1);
    h.wait_records(slot + 2, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    if (h.rises_after(armed) != 1)
      tb_error($sformatf("the fault pair rose %0d times after the flip", h.rises_after(armed)));
  endtask

  task automatic test_downstream();
    int unsigned first;
    int unsigned second;
    first  = h.param("first_slot");
    second = h.param("second_slot");
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    run_frames(0, first - 1);
    downstream_flip(first, h.param("first_target"), h.param("first_delay"));
    run_frames(first + 2, second - 1);
    downstream_flip(second, h.param("second_target"), h.param("second_delay"));
    run_frames(second + 2, h.param("frames") - 1);
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // A malformed frame, a recovery in mid-pass, STOP and START

  task automatic test_control();
    longint unsigned armed;
    int unsigned malformed;
    int unsigned timeout;
    int unsigned stop_after;
    malformed = h.param("malformed_slot");
    timeout = h.param("timeout_slot");
    stop_after = h.param("stop_after");
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    run_frames(0, malformed - 1);

    // Line one pixel short, followed at once by the SOF of the next frame
    h.sensor.short_line = h.param("malformed_line");
    h.sensor.short_pairs = 0;
    h.sensor.truncate_line = h.param("malformed_line");
    $display("control: frame %0d has line %0d one pixel short, then SOF at once", malformed + 1,
             h.param("malformed_line"));
    h.send(malformed);
    h.send(malformed + 1);
    h.wait_records(malformed + 2, RECORD_LIMIT);
    h.check_fault(1);
    run_frames(malformed + 2, timeout - 1);

    // Forced timeout in the middle of the pass
    send_and_arm(timeout, KIND_TIMEOUT, 0, h.param("timeout_line"), 0, armed);
    h.wait_records(timeout + 1, RECORD_LIMIT);
    check_applied("forced timeout");
    h.check_fault(FLT_PROGRESS_BIT);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
    run_frames(timeout + 1, stop_after - 1);

    // STOP and START between frames
    h.apb.write(REG_CTRL, 32'd1 << CTRL_STOP);
    h.wait_status(STATUS_RUNNING, 1'b0, 2000);
    $display("control: stopped at cycle %0d", h.cycle);
    h.wait_cycles(500);
    h.start();
    run_frames(stop_after, h.param("frames") - 1);
    if (record_grid_valid(stop_after + 1))
      tb_error($sformatf("frame %0d, the first after START, was mapped with a grid", stop_after + 1
               ));
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // Test-frame sequence with tone mapping on, at start-up

  task automatic test_kat();
    logic [31:0] status;
    h.set_bus_load();
    h.program_block(0);
    h.apb.write(REG_CTRL, (32'd1 << CTRL_START) | (32'd1 << CTRL_TEST));
    $display("control: START and TEST written at cycle %0d", h.cycle);
    if (h.params.exists("start_delay")) start_in_test_frame(h.param("start_delay"));
    h.wait_records(1, RECORD_LIMIT);
    h.check_test_record(1'b0);
    if (record_grid_valid(1)) tb_error("the first test frame was mapped with a grid");
    h.wait_records(2, RECORD_LIMIT);
    h.check_test_record(1'b0);
    check_grid_of(2, 1);
    h.check_no_faults("after the test frames");
    h.check_dropped(0);
    for (int unsigned index = 0; index < h.param("frames") - h.param("test_frames"); index++) begin
      h.send(index);
      h.wait_records(index + h.param("test_frames") + 1, RECORD_LIMIT);
    end
    if (record_grid_valid(3))
      tb_error("the first sensor frame was mapped with a test frame's grid");
    h.read_status(status);
    if (status[STATUS_TEST_PENDING] || status[STATUS_TEST_RUNNING])
      tb_error($sformatf("STATUS %h: test request pending or running at the end", status));
    h.check_no_faults("after the sensor frames");
    if (h.safety.rises != 0) tb_error("the fault pair rose");
    h.check_bursts_complete("at the end");
  endtask

  // Write START once the first test frame has run a set number of cycles
  task automatic start_in_test_frame(input int unsigned delay);
    longint unsigned running;
    h.wait_status(STATUS_TEST_RUNNING, 1'b1, 2000);
    running = h.cycle;
    $display("control: test frame running at cycle %0d", running);
    h.wait_until(running + longint'(delay) - START_LEAD);
    check_in_flight(1, 1'b0);
    h.start();
    $display("control: START %0d cycles after TEST_RUNNING read 1", h.cycle - running);
    check_in_flight(1, 1'b1);
  endtask

  // ------------------------------------------------------------------
  // START written in a line of a live frame, and between frame pairs

  task automatic send_and_start(input int unsigned index, input int unsigned line);
    fork
      h.send(index);
      begin
        wait (h.sof_count == index + 1 && h.beat_line == line);
        $display("control: START in line %0d of frame %0d", line, index + 1);
        h.start();
      end
    join
  endtask

  task automatic check_grid_of(input int unsigned count, input int unsigned named);
    logic [31:0] status;
    if (!h.records_seen.exists(count)) begin
      tb_error($sformatf("frame %0d has no record", count));
      return;
    end
    status = h.records_seen[count].words[1];
    if (!status[klt_pkg::REC_GRID] || status[31:klt_pkg::REC_GRID_FRAME_LSB] != 24'(named))
      tb_error($sformatf(
               "frame %0d: status %h, mapped with %s instead of the grid of frame %0d",
               count,
               status,
               status[klt_pkg::REC_GRID] ? $sformatf(
                   "the grid of frame %0d", status[31:klt_pkg::REC_GRID_FRAME_LSB]
               ) : "no grid",
               named
               ));
    else $display("control: frame %0d mapped with the grid of frame %0d", count, named);
  endtask

  task automatic test_start_live();
    string key;
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    for (int unsigned index = 0; index < h.param("frames"); index++) begin
      // Let the pass of the frame before become eligible, so that START drops it
      if (index != 0 && h.params.exists($sformatf("start_before_%0d", index))) begin
        h.wait_cycles(h.param("settle"));
        $display("control: START between frames %0d and %0d", index, index + 1);
        h.start();
      end

      key = $sformatf("start_line_%0d", index);
      if (h.params.exists(key)) send_and_start(index, h.param(key));
      else h.send(index);
      h.wait_records(index + 1, RECORD_LIMIT);
      if (index != 0 && h.params.exists($sformatf("start_line_%0d", index - 1)))
        check_grid_of(index + 1, index);
    end
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // START while a live frame drains behind the tone unit, and START with no
  // frame in flight

  // Cycles from the FRAME_COUNT and STATUS reads before a START write to
  // the end of that write
  localparam int unsigned START_LEAD = 11;
  localparam int unsigned END_POLLS = 2000;

  // Check that the frame with this count is the last granted, still active
  // and not yet recorded. FRAME_COUNT is read on the far side of STATUS
  // from the START, so that no grant can fall between the reads and it.
  task automatic check_in_flight(input int unsigned count, input bit after);
    logic [31:0] status;
    logic [31:0] granted;
    if (!after) h.apb.read(REG_FRAME_COUNT, granted);
    h.read_status(status);
    if (after) h.apb.read(REG_FRAME_COUNT, granted);
    if (!status[STATUS_FRAME_ACTIVE] || granted != count || h.records_seen.exists(count))
      tb_error($sformatf(
               "%s START: STATUS %h, FRAME_COUNT %0d, frame %0d %s, so START misses that frame in flight",
               after ? "after" : "before",
               status,
               granted,
               count,
               h.records_seen.exists(
                   count
               ) ? "recorded" : "not recorded"
               ));
  endtask

  // Check that no frame is in flight and the next one is not yet granted
  task automatic check_idle(input int unsigned count, input string when);
    logic [31:0] status;
    logic [31:0] granted;
    h.read_status(status);
    h.apb.read(REG_FRAME_COUNT, granted);
    if (status[STATUS_FRAME_ACTIVE] || status[STATUS_TEST_RUNNING] || granted != count)
      tb_error($sformatf(
               "%s START: STATUS %h, FRAME_COUNT %0d, so a frame is in flight or frame %0d granted",
               when,
               status,
               granted,
               count + 1
               ));
  endtask

  task automatic wait_frame_end(output longint unsigned ended);
    h.wait_status(STATUS_FRAME_ACTIVE, 1'b0, END_POLLS);
    ended = h.cycle;
  endtask

  // Send a frame and write START a set number of cycles after its last
  // beat, which is known from its SOF because the sensor sends a beat every
  // cycle of a line
  task automatic send_and_start_drain(input int unsigned index, input int unsigned delay);
    longint unsigned last;
    longint unsigned started;
    longint unsigned ended;
    fork
      h.send(index);
      begin
        wait (h.sof_count == index + 1);
        last = h.sof_cycle[index] + longint'(h.sensor.height * (h.sensor.width / 2) +
                                             (h.sensor.height - 1) * h.sensor.line_blank) - 1;
        h.wait_until(last + longint'(delay) - START_LEAD);
        check_in_flight(index + 1, 1'b0);
        h.start();
        started = h.cycle;
        check_in_flight(index + 1, 1'b1);
        wait_frame_end(ended);
        $display(
            "control: START %0d cycles after the last beat of frame %0d, which ended %0d cycles after it",
            started - last, index + 1, ended - last);
      end
    join
    if (!h.last_beat.exists(index) || h.last_beat[index] != last)
      tb_error($sformatf("frame %0d: last beat not at cycle %0d as its SOF gives", index + 1, last
               ));
  endtask

  // Send a frame and write START a set number of cycles after its end
  task automatic send_and_start_idle(input int unsigned index, input int unsigned delay);
    int unsigned sent;
    longint unsigned ended;
    sent = h.sensor.frames_sent;
    fork
      h.send(index);
      begin
        wait (h.sensor.frames_sent == sent + 1);
        wait_frame_end(ended);

        // Take the read that found the frame ended as the check before a START at once
        if (delay != 0) begin
          h.wait_cycles(delay);
          check_idle(index + 1, "before");
        end
        h.start();
        $display("control: START with no frame in flight, %0d cycles after the end of frame %0d",
                 h.cycle - ended, index + 1);
        check_idle(index + 1, "after");
      end
    join
  endtask

  task automatic test_start_drain_live();
    string delay_key;
    string idle_key;
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.sensor.frame_blank_cycles = h.param("frame_blank");
    h.frame_lines = h.param("height");
    h.bring_up(0);
    for (int unsigned index = 0; index < h.param("frames"); index++) begin
      delay_key = $sformatf("start_delay_%0d", index);
      idle_key  = $sformatf("start_idle_%0d", index);
      if (h.params.exists(delay_key)) send_and_start_drain(index, h.param(delay_key));
      else if (h.params.exists(idle_key)) send_and_start_idle(index, h.param(idle_key));
      else h.send(index);
      h.wait_records(index + 1, RECORD_LIMIT);

      // Check the grid of the frame after each START
      if (index == 0) continue;
      if (h.params.exists($sformatf("start_delay_%0d", index - 1))) check_grid_of(index + 1, index);
      else if (!h.params.exists($sformatf("start_idle_%0d", index - 1))) continue;
      else if (record_grid_valid(index + 1))
        tb_error($sformatf(
                 "frame %0d, the first after a START with no frame in flight, was mapped with a grid",
                 index + 1
                 ));
      else $display("control: frame %0d mapped with gain 1.0", index + 1);
    end
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // Zone rows past the frame's last quad row

  task automatic test_zone_grid();
    logic [31:0] corrected_before;
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    h.apb.read(REG_CORR_COUNT, corrected_before);
    run_frames(0, h.param("frames") - 1);
    check_corrections(corrected_before, h.param("frames"));
    for (int unsigned count = 2; count <= h.param("frames"); count++)
      check_grid_of(count, count - 1);
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // Tone line-buffer RAMs: a single flip in frame 2, a double flip in frame 4

  task automatic test_inject_line_buffer();
    logic [31:0] corrected_before;
    longint unsigned armed;
    int unsigned target;
    int unsigned single;
    int unsigned double;
    target = h.param("target");
    single = h.param("single_slot");
    double = h.param("double_slot");
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    check_refused(KIND_SINGLE, target, h.param("codeword"));
    check_refused(KIND_DOUBLE, target, h.param("codeword") - 1);
    run_frames(0, single - 1);

    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();
    send_and_arm(single, KIND_SINGLE, target, h.param("arm_line"), h.param("arm_delay"), armed);
    h.wait_records(single + 1, RECORD_LIMIT);
    check_applied("single flip");
    check_corrections(corrected_before, single + 1);
    run_frames(single + 1, double - 1);
    h.check_no_faults("after the single flip");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");

    reference_sof  = double + 1;
    reference_line = h.param("ref_line");
    reference_pair = h.param("ref_pair");
    send_and_arm(double, KIND_DOUBLE, target, h.param("arm_line"), h.param("arm_delay"), armed);
    h.wait_records(double + 1, RECORD_LIMIT);
    check_applied("double flip");
    if (!reference_seen) tb_error("the beat that reads the flipped word was never sent");
    check_rise(armed, reference_cycle, $sformatf(
               "frame %0d line %0d pair %0d", double + 1, reference_line, reference_pair), h.param(
               "transit_min"), h.param("transit_max"));
    h.check_fault(FLT_ECC_DATA_BIT);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
    h.send(double + 1);
    h.wait_records(double + 2, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    run_frames(double + 2, h.param("frames") - 1);
    if (h.rises_after(armed) != 1)
      tb_error($sformatf("the fault pair rose %0d times after the flip", h.rises_after(armed)));
    h.check_faults_exactly(32'd1 << FLT_ECC_DATA_BIT, "at the end");
    h.check_bursts_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // Grid banks: node 0 of the next pass that writes the bank

  // Run frames until the flip armed for a bank has been taken; returns the
  // frame whose pass took it, or 0
  task automatic run_until_applied(input int unsigned first, input int unsigned limit,
                                   input bit second, output int unsigned taken);
    bit armed;
    taken = 0;
    for (int unsigned index = first; index < limit; index++) begin
      h.send(index);
      h.wait_records(index + 1, RECORD_LIMIT);
      read_armed(armed);
      take_landing(index + 1, second, !armed);
      if (!armed) begin
        taken = index + 1;
        return;
      end
    end
  endtask

  task automatic test_inject_bank();
    logic [31:0] corrected_before;
    longint unsigned armed;
    int unsigned target;
    int unsigned single;
    int unsigned double;
    int unsigned frames;
    target = h.param("target");
    frames = h.param("frames");
    h.set_bus_load();
    h.sensor.line_blank = h.param("line_blank");
    h.bring_up(0);
    check_refused(KIND_SINGLE, target, h.param("codeword"));
    check_refused(KIND_DOUBLE, target, h.param("codeword") - 1);
    run_frames(0, 0);

    // Single flip, read twice in the frame after the pass that took it
    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();
    arm(KIND_SINGLE, target, 0, armed);
    run_until_applied(1, 3, 1'b0, single);
    if (single == 0) begin
      tb_error("the single flip was not taken by the passes of frames 2 and 3");
      return;
    end
    run_frames(single, single);
    check_corrections(corrected_before, single + 1);
    h.check_no_faults("after the single flip");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");

    // Double flip, found when the next frame loads its node rows
    arm(KIND_DOUBLE, target, 0, armed);
    run_until_applied(single + 1, single + 3, 1'b1, double);
    if (double == 0) begin
      tb_error("the double flip was not taken by the next two passes");
      return;
    end
    reference_sof  = double + 1;
    reference_line = 0;
    reference_pair = 0;
    run_frames(double, double);
    check_rise(armed, reference_cycle, $sformatf("SOF of frame %0d", double + 1), h.param(
               "transit_min"), h.param("transit_max"));
    h.check_fault(FLT_ECC_DATA_BIT);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
    run_frames(double + 1, double + 1);
    h.wait_pair_clear(CLEAR_LIMIT);
    if (record_grid_valid(double + 2))
      tb_error($sformatf("frame %0d, after the double flip, was mapped with a grid", double + 2));
    run_frames(double + 2, frames - 1);
    if (h.rises_after(armed) != 1)
      tb_error($sformatf("the fault pair rose %0d times after the flip", h.rises_after(armed)));
    h.check_faults_exactly(32'd1 << FLT_ECC_DATA_BIT, "at the end");
    h.check_bursts_complete("at the end");
  endtask

  // ------------------------------------------------------------------

  initial begin
    h.watch_writes = 1;
    h.begin_test();
    h.load_params("tone_fault.txt");
    load_paths();
    make_run_directory();
    case (h.test_name)
      "slverr": test_slverr();
      "downstream": test_downstream();
      "control": test_control();
      "kat": test_kat();
      "start_live": test_start_live();
      "start_drain_live": test_start_drain_live();
      "zone_grid": test_zone_grid();
      "inject": begin
        if (h.param("bank") != 0) test_inject_bank();
        else test_inject_line_buffer();
      end
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
