// Third design review testbench

`timescale 1ns / 1ps

module klt_review_tb;
  import klt_tb_pkg::*;

  localparam int unsigned FLT_EB_OVERFLOW_BIT = 0;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_BUS_ERROR_BIT = 5;
  localparam int unsigned FLT_COUNTER_BIT = 9;
  localparam int unsigned TARGET_ELASTIC = 3;
  localparam int unsigned TARGET_GREEN = 5;
  localparam int unsigned TARGET_FRAME_A = 0;
  localparam int unsigned TEST_LINE_IDLE = 16;
  localparam int unsigned STATS_BURSTS = 16;
  localparam int unsigned STATS_FIFO_BURSTS = 2;
  localparam int unsigned ROW_KEY = 4096;
  localparam int unsigned COMMIT_HOLD_LIMIT = 100000;
  localparam int unsigned RECOVERY_POLLS = 100;

  klt_tb_harness h (.extra_detect(1'b0));

  int unsigned width = 0;
  int unsigned height = 0;
  logic [39:0] y_base = '0;
  int unsigned y_stride = 1;
  logic [39:0] stats_base = '0;

  // ------------------------------------------------------------------
  // Addresses issued on AW

  int unsigned y_frames = 0;
  longint unsigned y_aw[int unsigned];
  int unsigned stats_aws = 0;

  always @(posedge h.clk) begin
    longint unsigned offset;
    if (h.rst_n === 1'b1 && h.m_axi_awvalid === 1'b1 && h.m_axi_awready === 1'b1 && height != 0)
    begin
      if (h.m_axi_awaddr >= y_base && h.m_axi_awaddr < y_base + 40'(height * y_stride)) begin
        offset = h.m_axi_awaddr - y_base;
        if (offset == 0) y_frames++;
        if (y_frames != 0) y_aw[(y_frames-1)*ROW_KEY+offset/y_stride] = h.cycle;
        if (h.trace && (offset == 0 || offset / y_stride == height - 1))
          $display(
              "trace: Y row %0d of frame %0d issued at cycle %0d",
              offset / y_stride,
              y_frames,
              h.cycle
          );
      end else if (h.m_axi_awaddr >= stats_base && h.m_axi_awaddr < stats_base + 40'd4096) begin
        stats_aws++;
      end
    end
  end

  task automatic wait_row(input int unsigned frame, input int unsigned row);
    int unsigned waited;
    waited = 0;
    while (!y_row_issued(
        frame, row
    )) begin
      @(posedge h.clk);
      if (++waited > RECORD_LIMIT)
        $fatal(1, "Y row %0d of frame %0d was never issued", row, frame + 1);
    end
  endtask

  function automatic bit y_row_issued(input int unsigned frame, input int unsigned row);
    return y_aw.exists(frame * ROW_KEY + row);
  endfunction

  // ------------------------------------------------------------------
  // Common steps

  // Poll STATUS until a bit is set; returns the cycle of the read that saw it
  task automatic poll_status(input int unsigned bit_index, input int unsigned limit,
                             output longint unsigned seen);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    seen  = 0;
    do begin
      h.read_status(status);
      polls++;
      if (polls > limit) begin
        tb_error($sformatf("STATUS %h: bit %0d not set in %0d reads", status, bit_index, limit));
        return;
      end
    end while (!status[bit_index]);
    seen = h.cycle;
  endtask

  task automatic wait_test_idle(input int unsigned limit);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      h.read_status(status);
      polls++;
      if (polls > limit) begin
        tb_error($sformatf("STATUS %h: test request still pending or running", status));
        return;
      end
    end while (status[STATUS_TEST_PENDING] || status[STATUS_TEST_RUNNING]);
  endtask

  // Check the status word of the record of one frame once it has arrived
  task automatic expect_aborted_record(input int unsigned frame);
    fork
      begin
        // Wake on each new record instead of a wait on the frame number,
        // because Verilator evaluates a wait condition from time 0, when the
        // copy of frame that this branch holds is still a null object.
        while (h.scoreboard.records < frame + 1) @(h.scoreboard.records);
        $display("record: frame %0d status %h", frame + 1, h.scoreboard.last_status);
        if (!h.scoreboard.last_status[REC_ABORTED])
          tb_error($sformatf("record of frame %0d is not aborted", frame + 1));
        if (h.scoreboard.last_status[REC_STATS])
          tb_error($sformatf("record of aborted frame %0d has status bit 4 set", frame + 1));
      end
    join_none
  endtask

  // ------------------------------------------------------------------
  // Statistics banks around an abort

  // Hold the responses from the AW of the chosen Y burst of a frame and let
  // the SLVERR go at a set cycle
  task automatic strike_slverr(
      input int unsigned frame, input int unsigned row, input longint unsigned release_cycle,
      output longint unsigned error_cycle, output int unsigned stats_issued);
    int unsigned errors_before;
    int unsigned waited;
    waited = 0;
    while (!y_row_issued(
        frame, row
    )) begin
      @(posedge h.clk);
      if (++waited > RECORD_LIMIT) begin
        tb_error($sformatf("Y row %0d of frame %0d was never issued", row, frame + 1));
        return;
      end
    end
    h.mem.hold_b  = 1;
    errors_before = h.mem.error_count;
    h.wait_until(release_cycle);
    h.mem.hold_b = 0;
    wait (h.mem.error_count != errors_before);
    error_cycle  = h.mem.last_error_cycle;
    stats_issued = stats_aws;
  endtask

  // Frame 0 calibrates the pipeline; each offset then aborts one frame and
  // three clean frames follow
  task automatic test_stats_abort(input bit upset);
    int unsigned offsets;
    int unsigned row;
    longint unsigned anchor;
    longint unsigned landed;
    longint unsigned recovering;
    longint unsigned error_cycle;
    int unsigned stats_issued;
    int unsigned frame;
    int offset;
    longint lag;
    int unsigned in_window;
    h.mem.aw_drop_percent = 0;
    h.mem.w_drop_percent = 0;
    h.mem.resp_latency = 20;
    offsets = h.param("offsets");
    row = h.param("error_row");
    in_window = 0;
    h.bring_up(0);
    h.send(0);

    // Take the pipeline lag from frame 0. The frames right after a recovery
    // start late, so they do not serve.
    wait_row(0, height - 1);
    lag = longint'(y_aw[height-1]) - longint'(h.last_beat[0]);
    $display("calibration: last Y burst of frame 1 issued %0d cycles after its last beat", lag);
    for (int index = 0; index < int'(offsets); index++) begin
      frame  = 1 + 4 * index;
      offset = h.param($sformatf("offset_%0d", index));
      wait_row(frame - 1, height - 1);
      $display("calibration: last Y burst of frame %0d issued %0d cycles after its last beat",
               frame, longint'(y_aw[(frame-1)*ROW_KEY+height-1]) - longint'(h.last_beat[frame-1]));
      expect_aborted_record(frame);
      fork
        h.send(frame);
        begin
          if (!upset) begin
            // Arm the error only once the previous frame's burst at this address has been paired
            wait (h.scoreboard.records >= frame);
            h.mem.inject_error(y_base + 40'(row * y_stride), RESP_SLVERR);
          end
          wait (h.last_beat.exists(frame));
          anchor = h.last_beat[frame] + longint'(lag);
          if (upset) begin
            h.wait_until(longint'(anchor) + offset - 3);
            h.arm_injection(KIND_COUNTER, TARGET_FRAME_A, 1);
            landed = h.cycle;
            $display(
                "strike: frame %0d, counter upset written %0d cycles from the expected last Y burst",
                frame + 1, longint'(landed) - longint'(anchor));

            // Hold the next SOF until the recovery has flushed, because the
            // recovery waits for the first SOF after its flush and drops one
            // that is already in the buffer
            poll_status(STATUS_RECOVERING, RECOVERY_POLLS, recovering);
            $display("strike: recovery seen at cycle %0d, next SOF sent after it", recovering);
          end else begin
            strike_slverr(frame, row, longint'(anchor) + offset, error_cycle, stats_issued);
            $display(
                "strike: frame %0d, SLVERR on Y row %0d answered %0d cycles from the expected last Y burst, last Y burst %s",
                frame + 1, row, longint'(error_cycle) - longint'(anchor), y_row_issued(
                frame, height - 1) ? "issued" : "not issued");
            if (!y_row_issued(frame, height - 1)) in_window++;
          end
        end
      join
      for (int unsigned next = 1; next <= 3; next++) h.send(frame + next);
    end
    h.wait_records(h.param("frames"), RECORD_LIMIT);
    if (!upset) begin
      $display("strike: %0d of %0d errors came before the frame's last Y burst", in_window,
               offsets);
      if (in_window == 0) tb_error("no SLVERR came before the DMA had taken the whole frame");
    end
    h.check_faults_exactly(32'd1 << (upset ? FLT_COUNTER_BIT : FLT_BUS_ERROR_BIT),
                           "after the aborted frames");
    h.wait_pair_clear(2000);
  endtask

  // Frame 0's block is still being read when frame 1 ends; a SLVERR on Y
  // row 0 of frame 1 then aborts it
  task automatic test_stats_readout_flush();
    longint unsigned error_cycle;
    int unsigned stats_issued;
    h.mem.aw_drop_percent = 0;
    h.mem.w_drop_percent = 0;
    h.mem.resp_latency = 700;
    $display("memory: no ready drops, %0d-cycle responses", h.mem.resp_latency);
    h.bring_up(0);
    expect_aborted_record(1);
    fork
      begin
        h.send(0);
        h.send(1);
      end
      begin
        wait (h.sof_count >= 2);
        h.mem.inject_error(y_base + 40'(h.param("error_row") * y_stride), RESP_SLVERR);
        wait (h.last_beat.exists(1));

        // Frame 1 has left every pixel unit well before this release
        strike_slverr(1, h.param("error_row"), h.last_beat[1] + 600, error_cycle, stats_issued);
        $display(
            "strike: SLVERR on frame 2 Y row %0d answered %0d cycles after its last beat, %0d of %0d statistics bursts of frame 1 issued",
            h.param("error_row"), error_cycle - h.last_beat[1], stats_issued, STATS_BURSTS);
        if (stats_issued > STATS_BURSTS - STATS_FIFO_BURSTS - 1)
          tb_error(
              $sformatf(
              "frame 1's block was fully read before the SLVERR (%0d bursts issued)", stats_issued
              ));
      end
    join
    h.send(2);
    h.wait_records(3, RECORD_LIMIT);
    h.send(3);
    h.wait_records(4, RECORD_LIMIT);
    h.check_faults_exactly(32'd1 << FLT_BUS_ERROR_BIT, "after the aborted frame");
    h.wait_pair_clear(2000);
  endtask

  // ------------------------------------------------------------------
  // Test frame

  // A geometry other than the reset one, START and TEST in one write, then
  // a new pattern committed while running
  task automatic test_first_commit();
    h.set_bus_load();
    h.program_block(0);
    h.apb.write(REG_CTRL, (32'd1 << CTRL_START) | (32'd1 << CTRL_TEST));
    $display("control: START and TEST written at cycle %0d", h.cycle);
    h.wait_records(1, RECORD_LIMIT);
    h.check_test_record(1'b0);
    h.check_no_faults("after the first test frame");

    h.load_registers(1);
    h.commit();
    h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
    $display("control: TEST written at cycle %0d after the new pattern", h.cycle);
    h.wait_records(2, RECORD_LIMIT);
    h.check_test_record(1'b0);
    h.check_no_faults("after the second test frame");
    h.send(0);
    h.wait_records(3, RECORD_LIMIT);
    h.check_no_faults("after the sensor frame");
  endtask

  // COMMIT of a new FRAME_SIZE as soon as the test frame runs
  task automatic test_commit_hold();
    longint unsigned seen;
    logic [31:0] status;
    h.set_bus_load();
    h.bring_up(0);
    h.load_registers(1);
    h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
    poll_status(STATUS_TEST_RUNNING, 1000, seen);
    h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
    h.read_status(status);
    $display("control: TEST_RUNNING seen at cycle %0d, COMMIT written by cycle %0d, STATUS %h",
             seen, h.cycle, status);
    h.wait_records(1, COMMIT_HOLD_LIMIT);
    h.check_test_record(1'b0);
    h.wait_status(STATUS_BUSY, 1'b0, 200000);
    h.check_no_faults("after the test frame");
    h.send(0);
    h.wait_records(2, RECORD_LIMIT);
    h.check_no_faults("after the sensor frame of the new geometry");
  endtask

  // A sensor SOF shortly after the test frame's last beat at 1,024 pixels
  task automatic test_wide_resume();
    longint unsigned started;
    longint unsigned last_test_beat;
    h.set_bus_load();
    h.bring_up(0);
    started = 0;
    fork
      h.send(0);
      begin
        wait (h.sof_count == 1 && h.beat_line == 4);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
        $display("control: TEST written at cycle %0d", h.cycle);
        poll_status(STATUS_TEST_RUNNING, 100000, started);
      end
    join

    // The generator sends one beat a cycle and idles 16 cycles after each line
    last_test_beat = started + height * (width / 2 + TEST_LINE_IDLE) - TEST_LINE_IDLE - 1;
    $display("control: test frame running at cycle %0d, last beat expected at %0d", started,
             last_test_beat);
    if (h.cycle >= last_test_beat + h.param("sof_gap"))
      tb_error($sformatf("cycle %0d is already past the planned sensor SOF", h.cycle));
    h.wait_until(last_test_beat + h.param("sof_gap"));
    h.send(1);
    $display("sensor: SOF of frame 1 at cycle %0d, %0d cycles after the expected last test beat",
             h.sof_cycle[1], longint'(h.sof_cycle[1]) - longint'(last_test_beat));
    h.send(2);
    h.send(3);
    h.wait_records(4, RECORD_LIMIT);
    h.apb.read_check(REG_FAULT_STATUS, 32'd0, 32'd1 << FLT_EB_OVERFLOW_BIT);
    h.check_dropped(h.param("dropped"));
    h.check_no_faults("after the frames");
    $display("ingress: elastic buffer peak %0d pairs", h.eb_peak);
  endtask

  // A double flip in the green line buffer during a test frame, and a sensor
  // SOF right after the recovery flush
  task automatic test_fault_pair();
    longint unsigned seen;
    logic [31:0] inj;
    h.set_bus_load();
    h.mem.resp_latency = 700;
    $display("memory: %0d-cycle responses", h.mem.resp_latency);
    h.bring_up(0);
    h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
    poll_status(STATUS_TEST_RUNNING, 1000, seen);
    h.wait_until(seen + 200);
    h.arm_injection(KIND_DOUBLE, TARGET_GREEN, 0);
    $display("inject: green line buffer double flip armed at cycle %0d", h.cycle);
    h.wait_pair(1'b1, 2000);
    $display("faults: pair raised at cycle %0d", h.cycle);

    // The flush comes with the detection, ahead of the pair
    h.wait_cycles(8);
    h.send(0);
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the flip was never applied", inj));
    h.wait_records(2, RECORD_LIMIT);
    if (h.scoreboard.last_flags[FLT_TEST_FRAME_BIT])
      tb_error($sformatf("record of the sensor frame has fault flags %h", h.scoreboard.last_flags));
    h.wait_pair_clear(2000);
    h.check_faults_exactly(32'd1 << FLT_ECC_DATA_BIT, "after the clean frame");
    h.clear_faults();
    h.send(1);
    h.wait_records(3, RECORD_LIMIT);
    h.check_no_faults("after the second sensor frame");
  endtask

  // ------------------------------------------------------------------
  // Injection and random start

  // Arm the elastic buffer again as soon as the first flip has cleared ARM
  task automatic test_inject_rearm();
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] inj;
    int unsigned polls;
    int unsigned arm_line;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, RECORD_LIMIT);
    h.apb.read(REG_CORR_COUNT, count_before);

    // Read the line ahead of the wait. Verilator waits on a function call
    // inside && as on a temporary, which never changes.
    arm_line = h.param("arm_line");
    fork
      h.send(1);
      begin
        wait (h.sof_count == 2 && h.beat_line == arm_line);
        h.arm_injection(KIND_SINGLE, TARGET_ELASTIC, 0);
        $display("inject: first flip armed at cycle %0d", h.cycle);
        do h.apb.read(REG_INJ_CTRL, inj); while (inj[0]);
        h.arm_injection(KIND_SINGLE, TARGET_ELASTIC, 4);
        $display("inject: ARM read 0, second flip armed at cycle %0d", h.cycle);
        polls = 0;
        do begin
          h.apb.read(REG_INJ_CTRL, inj);
          polls++;
        end while (inj[0] && polls < 200);
        if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the second flip was never applied", inj));
        else $display("inject: second flip applied by cycle %0d", h.cycle);
      end
    join
    h.send(2);
    h.wait_records(3, RECORD_LIMIT);
    h.apb.read(REG_CORR_COUNT, count_after);
    $display("corrected: CORR_COUNT %0d before, %0d after, %0d expected", count_before,
             count_after, h.param("corrected"));
    if (count_after - count_before != 32'(h.param("corrected")))
      tb_error(
          $sformatf(
          "CORR_COUNT rose by %0d, expected %0d", count_after - count_before, h.param("corrected")
          ));
    h.check_no_faults("after the corrected flips");
  endtask

  // First frames after a random start of every flop
  task automatic test_stats_random_start();
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.send(1);
    h.wait_records(2, RECORD_LIMIT);
    h.check_no_faults("after the first frames");
  endtask

  // ------------------------------------------------------------------

  initial begin
    h.begin_test();
    h.load_params("review.txt");
    width = h.param("width");
    height = h.param("height");
    h.frame_lines = height;
    y_base = 40'(h.param("y_base"));
    y_stride = h.param("y_stride");
    stats_base = 40'(h.param("stats_base"));
    case (h.test_name)
      "stats_abort_slverr": test_stats_abort(1'b0);
      "stats_abort_upset": test_stats_abort(1'b1);
      "stats_readout_flush": test_stats_readout_flush();
      "test_first_commit": test_first_commit();
      "test_commit_hold": test_commit_hold();
      "test_wide_resume": test_wide_resume();
      "test_fault_pair": test_fault_pair();
      "inject_rearm": test_inject_rearm();
      "stats_random_start": test_stats_random_start();
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
