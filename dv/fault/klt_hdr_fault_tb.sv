// HDR merge fault testbench

`timescale 1ns / 1ps

module klt_hdr_fault_tb;
  import klt_tb_pkg::*;

  localparam int unsigned PAIR_LIMIT = 16;
  localparam int unsigned KIND_TIMEOUT = 3;
  localparam int unsigned MAX_EXPOSURES = 3;
  localparam int unsigned RECOVERY_POLLS = 100;
  localparam int unsigned CLEAR_LIMIT = 2000;
  localparam int unsigned FLT_ECC_DATA_BIT = 2;
  localparam int unsigned FLT_BUS_ERROR_BIT = 5;

  logic upset_mark = 1'b0;
  int unsigned timed_target = 0;

  klt_tb_harness h (.extra_detect(upset_mark));

  // ------------------------------------------------------------------
  // Sensor beats at the port: SOFs by exposure, and the first marked beat

  int unsigned exposure_sofs[MAX_EXPOSURES] = '{0, 0, 0};
  bit reference_seen = 0;
  longint unsigned reference_cycle = 0;

  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1 && h.s_axis_tvalid === 1'b1) begin
      if (h.s_axis_tuser === 1'b1 && h.s_axis_tdest < MAX_EXPOSURES)
        exposure_sofs[h.s_axis_tdest]++;
      if (h.sensor_mark === 1'b1 && !reference_seen) begin
        reference_seen  = 1;
        reference_cycle = h.cycle;
      end
    end
  end

  // ------------------------------------------------------------------
  // Common steps

  task automatic send_stream(input int unsigned index);
    $display("sensor: stream %0d at cycle %0d", index, h.cycle);
    h.sensor.send_stream($sformatf("%s/stream_%0d.hex", h.vector_directory, index));
    $display("sensor: stream %0d sent, %0d lines, at cycle %0d, SOFs by exposure %0d %0d %0d",
             index, h.sensor.stream_lines, h.cycle, exposure_sofs[0], exposure_sofs[1],
             exposure_sofs[2]);
  endtask

  // Wait inside the stream that has just started until a number of its
  // lines have ended, then for a delay
  task automatic wait_stream_line(input int unsigned line, input int unsigned delay);
    @(posedge h.clk);
    wait (h.sensor.stream_lines == line);
    h.wait_cycles(delay);
  endtask

  // Mark the cycle in which an upset or a forced timeout acts, for the
  // safety monitor's latency
  task automatic mark_upset();
    @(negedge h.clk);
    upset_mark = 1'b1;
    @(negedge h.clk);
    upset_mark = 1'b0;
  endtask

  task automatic arm(input int unsigned kind, input int unsigned target,
                     input int unsigned flip_bit, output longint unsigned armed);
    h.arm_injection(kind, target, flip_bit);
    armed = h.cycle;
    $display("inject: kind %0d target %0d bit %0d armed at cycle %0d, SOFs by exposure %0d %0d %0d",
             kind, target, flip_bit, armed, exposure_sofs[0], exposure_sofs[1], exposure_sofs[2]);
  endtask

  task automatic check_applied();
    logic [31:0] inj;
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h: the injection was never applied", inj));
    else $display("inject: INJ_CTRL %h, applied", inj);
  endtask

  // An arming past the codeword or counter width ends in PSLVERR and leaves
  // nothing armed
  task automatic check_refused(input int unsigned kind, input int unsigned target,
                               input int unsigned flip_bit);
    logic [31:0] inj;
    h.apb.expect_error(1'b1, REG_INJ_CTRL,
                       32'd1 | (32'(kind) << 1) | (32'(target) << 8) | (32'(flip_bit) << 16), 4'hF);
    h.apb.read(REG_INJ_CTRL, inj);
    if (inj[0]) tb_error($sformatf("INJ_CTRL %h armed by a refused write", inj));
    else $display("inject: kind %0d target %0d bit %0d refused", kind, target, flip_bit);
  endtask

  function automatic void print_latency(input string what, input longint measured,
                                        input int transit_min, input int transit_max);
    $display(
        "latency: target %0d (%s), pair %0d cycles after the reference, read after %0d to %0d cycles, so %0d to %0d cycles from the read",
        timed_target, what, measured, transit_min, transit_max, measured - transit_max,
        measured - transit_min);
    if (measured < 0) tb_error($sformatf("latency: the pair rose %0d cycles early", -measured));
    else if (measured - transit_max > longint'(PAIR_LIMIT))
      tb_error($sformatf("latency: pair %0d cycles after the latest read", measured - transit_max));
  endfunction

  task automatic check_rise(input longint unsigned from, input longint unsigned reference,
                            input string what, input int transit_min, input int transit_max);
    longint rise;
    rise = h.first_rise_after(from);
    if (rise < 0) tb_error("latency: the fault pair never rose");
    else print_latency(what, rise - longint'(reference), transit_min, transit_max);
  endtask

  task automatic check_recovered(input longint unsigned armed, input int unsigned fault_bit);
    h.wait_status(STATUS_RECOVERING, 1'b0, RECOVERY_POLLS);
    h.check_faults_exactly(32'd1 << fault_bit, "after the recovery");
    h.clear_faults();
    h.check_no_faults("after the clear");
    if (h.rises_after(armed) != 1)
      tb_error($sformatf("the fault pair rose %0d times after the fault", h.rises_after(armed)));
  endtask

  // Frames after the faulted one, each sent once the one before is recorded
  task automatic run_frames_after(input int unsigned first, input bit raised);
    for (int unsigned index = first; index < h.param("frames"); index++) begin
      send_stream(index);
      h.wait_records(index + 1, RECORD_LIMIT);
      if (raised && index == first) h.wait_pair_clear(CLEAR_LIMIT);
    end
  endtask

  // ------------------------------------------------------------------
  // Stagger store banks

  task automatic test_bank();
    logic [31:0] corrected_before;
    logic [31:0] corrected_after;
    longint unsigned armed;
    int unsigned flip_bit;
    int unsigned flipped;
    int unsigned arm_line;
    int unsigned arm_delay;
    bit double_flip;
    timed_target = h.param("target");
    flip_bit = h.param("flip_bit");
    flipped = h.param("flipped");
    arm_line = h.param("arm_line");
    arm_delay = h.param("arm_delay");
    double_flip = h.param("double") != 0;
    $display("bank: target %0d, %s flip of bit %0d, E %0d", timed_target,
             double_flip ? "double" : "single", flip_bit, h.param("exposures"));
    h.set_bus_load();
    h.bring_up(0);
    check_refused(KIND_SINGLE, timed_target, h.param("codeword"));
    check_refused(KIND_DOUBLE, timed_target, h.param("codeword") - 1);

    for (int unsigned index = 0; index < flipped; index++) begin
      send_stream(index);
      h.wait_records(index + 1, RECORD_LIMIT);
    end
    h.apb.read(REG_CORR_COUNT, corrected_before);
    h.rise_cycles.delete();

    // Arm in the blanking before the line that writes the word
    fork
      send_stream(flipped);
      begin
        wait_stream_line(arm_line, arm_delay);
        arm(double_flip ? KIND_DOUBLE : KIND_SINGLE, timed_target, flip_bit, armed);
        if (!double_flip) h.safety.expect_low();
      end
    join
    h.wait_records(flipped + 1, RECORD_LIMIT);
    check_applied();
    if (!reference_seen) tb_error("the beat that reads the word first was never sent");
    else
      $display("bank: the first beat that reads the word was sent at cycle %0d", reference_cycle);

    if (double_flip) begin
      check_rise(armed, reference_cycle, "first read of the flipped word", h.param("transit_min"),
                 h.param("transit_max"));
      h.check_fault(FLT_ECC_DATA_BIT);
      run_frames_after(flipped + 1, 1'b1);
      check_recovered(armed, FLT_ECC_DATA_BIT);
    end else begin
      run_frames_after(flipped + 1, 1'b0);
      h.apb.read(REG_CORR_COUNT, corrected_after);
      $display("corrected: CORR_COUNT %0d before, %0d after, %0d expected", corrected_before,
               corrected_after, h.param("corrections"));
      if (corrected_after - corrected_before != h.param("corrections"))
        tb_error($sformatf(
                 "CORR_COUNT rose by %0d for a word read %0d times",
                 corrected_after - corrected_before,
                 h.param(
                     "corrections"
                 )
                 ));
      h.check_no_faults("after a corrected flip");
      if (h.rise_cycles.size() != 0) tb_error("the fault pair rose for a corrected flip");
    end
    h.check_bursts_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // Exposure line counter copies

  task automatic test_counter();
    longint unsigned armed;
    int unsigned flip_bit;
    int unsigned arm_line;
    int unsigned arm_delay;
    timed_target = h.param("target");
    flip_bit = h.param("flip_bit");
    arm_line = h.param("arm_line");
    arm_delay = h.param("arm_delay");
    $display("counter: target %0d bit %0d, E %0d", timed_target, flip_bit, h.param("exposures"));
    h.set_bus_load();
    h.bring_up(0);
    check_refused(KIND_COUNTER, timed_target, h.param("counter_width"));

    send_stream(0);
    h.wait_records(1, RECORD_LIMIT);
    h.rise_cycles.delete();

    // Upset the copy with every exposure of frame 2 in flight
    fork
      send_stream(1);
      begin
        wait_stream_line(arm_line, arm_delay);
        arm(KIND_COUNTER, timed_target, flip_bit, armed);
        mark_upset();
      end
    join
    h.wait_records(2, RECORD_LIMIT);
    check_applied();
    check_rise(armed, armed, "INJ_CTRL write", 0, 0);
    h.check_fault(h.param("fault_bit"));
    run_frames_after(2, 1'b1);
    check_recovered(armed, h.param("fault_bit"));
    h.check_bursts_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // Start, recovery and reset in mid-stagger

  // START after the SOF of exposure 0 and before that of the last exposure:
  // the rest of that sensor frame is dropped and the next one is the first
  task automatic test_start_mid_stagger();
    logic [31:0] status;
    logic [31:0] frames;
    int unsigned start_line;
    int unsigned start_delay;
    int unsigned started;
    int unsigned last;
    start_line = h.param("start_line");
    start_delay = h.param("start_delay");
    started = h.param("started");
    last = h.param("exposures") - 1;
    h.set_bus_load();
    h.program_block(0);
    h.rise_cycles.delete();
    fork
      begin
        for (int unsigned index = 0; index < h.param("frames"); index++) send_stream(index);
      end
      begin
        wait_stream_line(start_line, start_delay);
        h.start();
        $display("control: START with SOFs by exposure %0d %0d %0d, sensor beat of exposure %0d",
                 exposure_sofs[0], exposure_sofs[1], exposure_sofs[2], h.s_axis_tdest);
        for (int unsigned exposure = 0; exposure <= last; exposure++)
        if (exposure_sofs[exposure] != (exposure < started ? 1 : 0))
          tb_error(
              $sformatf(
              "control: %0d SOFs of exposure %0d before START", exposure_sofs[exposure], exposure));
        h.read_status(status);
        if (!status[STATUS_RUNNING])
          tb_error($sformatf("STATUS %h: not running after START", status));
      end
    join
    h.wait_records(h.param("recorded"), RECORD_LIMIT);
    h.apb.read(REG_FRAME_COUNT, frames);
    $display("control: FRAME_COUNT %0d after %0d streams", frames, h.param("frames"));
    if (frames != h.param("recorded"))
      tb_error($sformatf("FRAME_COUNT %0d, expected %0d", frames, h.param("recorded")));
    h.check_no_faults("after the frames");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose");
    h.check_bursts_complete("at the end");
  endtask

  // A recovery in frame 2 before its last exposure has started: the SOFs
  // that follow must not start a frame
  task automatic test_recovery_mid_stagger();
    longint unsigned armed;
    int unsigned arm_line;
    int unsigned arm_delay;
    int unsigned started;
    int unsigned last;
    timed_target = h.param("target");
    arm_line = h.param("arm_line");
    arm_delay = h.param("arm_delay");
    started = h.param("started");
    last = h.param("exposures") - 1;
    h.set_bus_load();
    h.bring_up(0);
    send_stream(0);
    h.wait_records(1, RECORD_LIMIT);
    h.rise_cycles.delete();
    fork
      send_stream(1);
      begin
        wait_stream_line(arm_line, arm_delay);
        for (int unsigned exposure = 0; exposure <= last; exposure++)
        if (exposure_sofs[exposure] != (exposure < started ? 2 : 1))
          tb_error(
              $sformatf(
              "recovery: %0d SOFs of exposure %0d at the arming", exposure_sofs[exposure], exposure
              ));
        arm(h.param("kind"), timed_target, h.param("flip_bit"), armed);
        mark_upset();
      end
    join
    h.wait_records(2, RECORD_LIMIT);
    check_applied();
    check_rise(armed, armed, "INJ_CTRL write", 0, 0);
    h.check_fault(h.param("fault_bit"));
    run_frames_after(2, 1'b1);
    check_recovered(armed, h.param("fault_bit"));
    h.check_bursts_complete("at the end");
  endtask

  // Reset inside a line of exposure 2 of frame 2 and an access in the first
  // cycle after it. The block is programmed and started while the rest of
  // that frame still streams, and must then take the same frames as before.
  task automatic test_reset_mid_stagger();
    int unsigned reset_line;
    int unsigned bursts;
    int unsigned sent;
    reset_line = h.param("reset_line");
    h.set_bus_load();
    h.bring_up(0);
    send_stream(0);
    h.wait_records(1, RECORD_LIMIT);
    sent = h.sensor.frames_sent;
    fork
      begin
        send_stream(1);
        for (int unsigned index = 0; index < h.param("frames"); index++) send_stream(index);
      end
      begin
        wait_stream_line(reset_line, h.param("line_blank") + 16);
        @(negedge h.clk);
        h.rst_n <= 1'b0;
        $display(
            "reset: asserted at cycle %0d, SOFs by exposure %0d %0d %0d, %0d bursts outstanding",
            h.cycle, exposure_sofs[0], exposure_sofs[1], exposure_sofs[2], h.mem.outstanding);
        repeat (8) @(posedge h.clk);
        h.scoreboard.restart();
        bursts = h.mem.aw_count;
        @(negedge h.clk);
        h.rst_n <= 1'b1;
        repeat (2) @(posedge h.clk);

        // Access the block in the first cycle after reset
        h.apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
        $display("reset: ID read in the first cycle after reset");
        h.apb.read_check(REG_STATUS, 32'd0, 32'd1 << STATUS_RUNNING);
        h.apb.read_check(REG_FRAME_COUNT, 32'd0, 32'hFFFF_FFFF);
        h.apb.read_check(REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
        h.rise_cycles.delete();

        // Program and start while the sensor runs on
        h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
        h.load_registers(0);
        h.commit();
        h.apb.write(REG_IRQ_ENABLE, 32'h1F);
        if (h.mem.aw_count != bursts) tb_error("reset: memory written after reset before start");
        h.start();
        $display("reset: START after %0d lines of the interrupted stream", h.sensor.stream_lines);
        if (h.sensor.frames_sent != sent)
          tb_error("reset: the interrupted stream ended before START");
      end
    join
    h.wait_records(h.param("frames"), RECORD_LIMIT);
    h.check_no_faults("after the frames");
    if (h.rise_cycles.size() != 0) tb_error("the fault pair rose after reset");
    h.check_bursts_complete("at the end");
  endtask

  // ------------------------------------------------------------------
  // SLVERR on the last burst of a plane

  task automatic test_slverr_last_burst();
    h.set_bus_load();
    h.bring_up(0);
    h.mem.inject_error(h.last_plane_byte(0, 0), RESP_SLVERR);
    send_stream(0);
    h.wait_records(1, RECORD_LIMIT);
    h.check_status_bit(REC_BUS_ERROR, 1'b1);
    h.check_fault(FLT_BUS_ERROR_BIT);
    send_stream(1);
    h.wait_records(2, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    h.mem.inject_error(h.last_plane_byte(2, 1), RESP_SLVERR);
    send_stream(2);
    h.wait_records(3, RECORD_LIMIT);
    h.check_status_bit(REC_BUS_ERROR, 1'b1);
    send_stream(3);
    h.wait_records(4, RECORD_LIMIT);
    h.wait_pair_clear(CLEAR_LIMIT);
    h.check_faults_exactly(32'd1 << FLT_BUS_ERROR_BIT, "after the frames");
    if (h.mem.error_q.size() != 0)
      tb_error($sformatf("slverr: %0d injected errors never hit a burst", h.mem.error_q.size()));
    h.check_bursts_complete("at the end");
  endtask

  // ------------------------------------------------------------------

  initial begin
    h.begin_test();
    h.load_params("hdr_fault.txt");
    case (h.test_name)
      "bank": test_bank();
      "counter": test_counter();
      "start_mid_stagger": test_start_mid_stagger();
      "recovery_mid_stagger": test_recovery_mid_stagger();
      "reset_mid_stagger": test_reset_mid_stagger();
      "slverr_last_burst": test_slverr_last_burst();
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
