// Top-level testbench

`timescale 1ns / 1ps

module klt_top_tb;
  import klt_tb_pkg::*;

  localparam int unsigned INGRESS_TRANSIT = 6;
  localparam int unsigned FULL_LINE_BLANK = 280;
  localparam int unsigned FULL_RATE_FRAME_BLANK = 90;
  localparam int unsigned STATS_BYTES = 4096;
  localparam int unsigned EB_PAIRS = 1024;
  localparam int unsigned STATUS_LOCKED_BIT = 4;
  localparam int unsigned STATUS_COMMIT_FAILED = 7;
  localparam int unsigned HDR_RECORD_LIMIT = 4_000_000;

`ifdef KLT_TB_FULL_FRAME
  parameter int unsigned MAX_PIXELS = 3840 * 2160;
`else
  parameter int unsigned MAX_PIXELS = 3840 * 32;
`endif

  klt_tb_harness #(.MAX_PIXELS(MAX_PIXELS)) h (.extra_detect(1'b0));

`ifdef KLT_TB_FULL_FRAME
  localparam int unsigned PLANE_FIFO_WORDS = 256;
  localparam int unsigned STATS_FIFO_WORDS = 32;

  // Track the DMA occupancy peaks at the paths of the DMA document
  int unsigned y_fifo_peak = 0;
  int unsigned uv_fifo_peak = 0;
  int unsigned stats_fifo_peak = 0;
  int unsigned outstanding_peak = 0;
  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1) begin
      if (!$isunknown(h.dut.u_dma.data_count[0]) && h.dut.u_dma.data_count[0] > y_fifo_peak)
        y_fifo_peak <= h.dut.u_dma.data_count[0];
      if (!$isunknown(h.dut.u_dma.data_count[1]) && h.dut.u_dma.data_count[1] > uv_fifo_peak)
        uv_fifo_peak <= h.dut.u_dma.data_count[1];
      if (!$isunknown(h.dut.u_dma.data_count[2]) && h.dut.u_dma.data_count[2] > stats_fifo_peak)
        stats_fifo_peak <= h.dut.u_dma.data_count[2];
      if (!$isunknown(h.dut.u_dma.outstanding) && h.dut.u_dma.outstanding > outstanding_peak)
        outstanding_peak <= h.dut.u_dma.outstanding;
    end
  end
`endif

  // ------------------------------------------------------------------
  // Tests

  // Frames of several sizes, formats, phases and ranges, one commit each
  task automatic test_frames();
    int unsigned frames;
    frames = h.scoreboard.slots;
    h.set_bus_load();
    h.sensor.gap_percent = 5;
    h.bring_up(0);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      if (frame != 0) begin
        h.load_registers(frame);
        h.commit();
      end
      h.send(frame);
      h.wait_records(frame + 1, 400000);
    end
  endtask

  // Two frames back to back, the second committed while the first runs
  task automatic test_back_to_back_commit();
    h.set_bus_load();
    h.bring_up(0);
    h.sensor.line_blank = 8;
    fork
      begin
        h.send(0);
        h.send(1);
      end
      begin
        wait (h.sensor.current_line == 4);
        @(posedge h.clk);
        h.load_registers(1);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        h.apb.read_check(REG_STATUS, 32'd1 << STATUS_BUSY, 32'd1 << STATUS_BUSY);
      end
    join
    h.wait_records(2, 400000);
    h.wait_status(STATUS_BUSY, 1'b0, 1000);
  endtask

  // Back-to-back small frames at minimum blanking
  task automatic test_minimum_blanking();
    int unsigned frames;
    frames = h.scoreboard.slots;
    h.set_bus_load();
    h.bring_up(0);
    h.sensor.line_blank = 2;
    for (int unsigned frame = 0; frame < frames; frame++) h.send(frame);
    h.wait_records(frames, 400000);
  endtask

  // Reset released while the sensor streams, then a clean first frame
  task automatic test_reset_midframe();
    int unsigned stop_after;
    int unsigned bursts;
    logic [31:0] value;
    h.set_bus_load();
    h.load_input(0);
    h.sensor.line_blank = 8;
    stop_after = 1000;
    h.rst_n <= 1'b0;
    fork
      begin
        while (h.sensor.frames_sent < stop_after) h.sensor.send_frame();
      end
      begin
        wait (h.sensor.frames_sent == 1 && h.sensor.current_line == int'(h.sensor.height / 2));
        @(negedge h.clk);
        h.rst_n <= 1'b1;
        repeat (2) @(posedge h.clk);

        // Access the block in the first cycle after reset
        h.apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
        $display("reset: ID read in the first cycle after reset");
        h.apb.read_check(REG_STATUS, 32'd0, 32'd1 << STATUS_RUNNING);

        // Stay stopped for two frames with no fault and no write
        wait (h.sensor.frames_sent == 4);
        h.apb.read_check(REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
        h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
        h.load_registers(0);
        h.commit();
        if (h.mem.aw_count != 0 || h.mem.w_count != 0)
          tb_error($sformatf(
                   "reset: %0d addresses and %0d beats written before start",
                   h.mem.aw_count,
                   h.mem.w_count
                   ));
        if (h.safety.rises != 0) tb_error($sformatf("reset: fault pair raised before start"));

        // Start in mid-frame so that exactly one full frame follows
        wait (h.sensor.current_line == int'(h.sensor.height / 2));
        @(posedge h.clk);
        stop_after = h.sensor.frames_sent + 2;
        h.start();
      end
    join
    h.wait_records(1, 400000);
    h.apb.read_check(REG_FAULT_STATUS, 32'd0, 32'hFFFF_FFFF);
    h.apb.read(REG_FRAME_COUNT, value);
    $display("reset: FRAME_COUNT %0d after the first frame", value);

    // Reset again while the next frame is being written
    bursts = h.mem.aw_count;
    fork
      h.send(0);
      begin
        wait (h.mem.aw_count >= bursts + 6);
        @(negedge h.clk);
        h.rst_n <= 1'b0;
        $display("reset: asserted at cycle %0d with %0d bursts outstanding", h.cycle,
                 h.mem.outstanding);
        repeat (8) @(posedge h.clk);
        h.scoreboard.restart();
        bursts = h.mem.aw_count;
        @(negedge h.clk);
        h.rst_n <= 1'b1;
        repeat (2) @(posedge h.clk);
        h.apb.read_check(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
        h.apb.read_check(REG_FRAME_COUNT, 32'd0, 32'hFFFF_FFFF);
      end
    join

    // Bring the block up again without a new reset and check the next frame
    h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    h.load_registers(0);
    h.commit();
    if (h.mem.aw_count != bursts) tb_error("reset: memory written after reset before start");
    h.start();
    h.send(0);
    h.wait_records(1, 400000);
  endtask

  // A one-cycle reset that meets a sensor beat, outstanding bursts and the
  // setup phase of an APB read, which then completes after the reset
  task automatic test_reset_access();
    int unsigned bursts;
    int unsigned sent;
    logic [31:0] value;
    bit hit;
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.wait_records(1, 400000);

    bursts = h.mem.aw_count;
    sent = h.sensor.frames_sent;
    hit = 0;
    fork
      h.send(0);
      begin
        // Start looking at frame 2's first burst. The tone unit's row of
        // delay brings its later bursts after its last beat, and by the next
        // frame the first bursts have been answered to the scoreboard.
        wait (h.mem.aw_count > bursts);

        // Pulse reset in a cycle with a beat valid and a burst outstanding
        while (!hit && h.sensor.frames_sent == sent) begin
          @(negedge h.clk);
          hit = h.s_axis_tvalid === 1'b1 && h.mem.outstanding > 0;
        end
        if (!hit) $fatal(1, "reset: frame 2 ended with no beat that meets an outstanding burst");
        $display(
            "reset: pulsed at cycle %0d with %0d bursts outstanding, sensor line %0d of frame 2",
            h.cycle, h.mem.outstanding, h.sensor.current_line);
        fork
          h.apb.read(REG_ID, value);
          begin
            @(negedge h.clk);
            h.rst_n <= 1'b0;
            @(negedge h.clk);
            h.rst_n <= 1'b1;
          end
        join
        if (value !== ID_VALUE)
          tb_error($sformatf("reset: ID read through the reset returned %h", value));
        $display("reset: ID read held through the reset returned %h", value);
        h.scoreboard.restart();
        bursts = h.mem.aw_count;
      end
    join

    // Bring the block up again without a new reset and check the next frame
    h.apb.read_check(REG_FRAME_COUNT, 32'd0, 32'hFFFF_FFFF);
    h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    h.load_registers(0);
    h.commit();
    if (h.mem.aw_count != bursts) tb_error("reset: memory written after reset before start");
    h.start();
    h.send(0);
    h.wait_records(1, 400000);
  endtask

  // Host requests that meet in one write, a commit behind a frame in flight
  // and a write refused by the lock
  task automatic test_requests_meet();
    logic [31:0] status;
    h.set_bus_load();
    h.reset_block(16);
    h.wait_status(STATUS_INIT_BUSY, 1'b0, 20000);
    h.load_registers(0);
    h.apb.write(REG_IRQ_ENABLE, 32'h1F);

    // COMMIT with START before any commit is refused as a whole
    h.apb.expect_error(1'b1, REG_CTRL, (32'd1 << CTRL_COMMIT) | (32'd1 << CTRL_START), 4'hF);
    h.read_status(status);
    if (status[STATUS_BUSY] || status[STATUS_RUNNING])
      tb_error($sformatf("meet: refused COMMIT and START took effect, STATUS %h", status));
    $display("meet: COMMIT with START refused before the first commit");

    // After a commit both act, the commit first
    h.commit();
    h.apb.write(REG_CTRL, (32'd1 << CTRL_COMMIT) | (32'd1 << CTRL_START));
    h.wait_status(STATUS_BUSY, 1'b0, 200000);
    h.apb.read_check(REG_STATUS, 32'd1 << STATUS_RUNNING, 32'd1 << STATUS_RUNNING);
    $display("meet: COMMIT with START accepted");

    // A commit written during a frame waits for its drain
    fork
      h.send(0);
      begin
        h.wait_status(STATUS_FRAME_ACTIVE, 1'b1, 200000);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        $display("meet: commit requested with a frame in flight");
      end
    join
    h.wait_records(1, 400000);
    h.wait_status(STATUS_BUSY, 1'b0, 200000);

    // STOP wins over START and over TEST in one write
    h.apb.write(REG_CTRL, (32'd1 << CTRL_START) | (32'd1 << CTRL_STOP));
    h.wait_status(STATUS_RUNNING, 1'b0, 2000);
    h.apb.write(REG_CTRL, (32'd1 << CTRL_TEST) | (32'd1 << CTRL_STOP));
    h.apb.read_check(REG_STATUS, 32'd0, (32'd1 << STATUS_RUNNING) | (32'd1 << STATUS_TEST_PENDING));
    $display("meet: STOP won over START and over TEST");

    // Lock the set, then a write to a locked register is refused
    h.apb.write(16'h718, 32'd1);
    h.commit();
    h.apb.read_check(REG_STATUS, 32'd1 << STATUS_LOCKED_BIT, 32'd1 << STATUS_LOCKED_BIT);
    h.apb.expect_error(1'b1, 16'h100, 32'h0010_0040, 4'hF);
    $display("meet: write to FRAME_SIZE refused by the lock");

    // The block still runs with the locked set
    h.start();
    for (int unsigned frame = 1; frame < 6; frame++) h.send(frame);
    h.wait_records(6, 400000);
  endtask

  // A line one pixel short followed at once by SOF
  task automatic test_short_line_sof();
    h.set_bus_load();
    h.bring_up(0);
    h.sensor.short_line = 5;
    h.sensor.truncate_line = 5;
    h.send(0);
    h.send(1);
    h.wait_records(2, 400000);
    h.apb.read_check(REG_FAULT_STATUS, 32'd1 << klt_pkg::FLT_MALFORMED,
                     32'd1 << klt_pkg::FLT_MALFORMED);
    h.apb.read_check(REG_IRQ_STATUS, (32'd1 << IRQ_FRAME_ABORTED) | (32'd1 << IRQ_FRAME_DONE),
                     (32'd1 << IRQ_FRAME_ABORTED) | (32'd1 << IRQ_FRAME_DONE));
  endtask

  // SLVERR on the last burst of the Y plane, then of the UV plane
  task automatic test_slverr_last_burst();
    h.set_bus_load();
    h.bring_up(0);
    h.mem.inject_error(h.last_plane_byte(0, 0), RESP_SLVERR);
    h.send(0);
    h.wait_records(1, 400000);
    h.check_status_bit(REC_BUS_ERROR, 1'b1);
    h.send(1);
    h.wait_records(2, 400000);
    h.mem.inject_error(h.last_plane_byte(2, 1), RESP_SLVERR);
    h.send(2);
    h.wait_records(3, 400000);
    h.check_status_bit(REC_BUS_ERROR, 1'b1);
    h.send(3);
    h.wait_records(4, 400000);
    h.apb.read_check(REG_FAULT_STATUS, 32'd1 << klt_pkg::FLT_BUS_ERROR,
                     32'd1 << klt_pkg::FLT_BUS_ERROR);
    if (h.mem.error_q.size() != 0)
      tb_error($sformatf("slverr: %0d injected errors never hit a burst", h.mem.error_q.size()));
  endtask

  // Staging rewritten right after a grant and during a commit
  task automatic test_staging_rewrite();
    logic [31:0] count;
    logic [31:0] status;
    h.set_bus_load();
    h.bring_up(0);
    fork
      begin
        h.send(0);
        h.send(1);
        h.wait_records(2, 400000);
        h.send(2);
      end
      begin
        // Rewrite the staging as soon as frame 0 is granted
        do h.apb.read(REG_FRAME_COUNT, count); while (count == 32'd0);
        $display("staging: grant seen at cycle %0d", h.cycle);
        h.load_registers(1);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        h.apb.read(REG_STATUS, status);
        if (!status[STATUS_BUSY] || h.sensor.frames_sent != 0)
          tb_error($sformatf(
                   "staging: the commit is not pending while frame 0 runs (status %h)", status));

        // Every staging write must fail while the commit is pending
        h.apb.expect_error(1'b1, REG_BAYER, 32'd3, 4'hF);
        h.apb.expect_error(1'b1, REG_FRAME_SIZE, 32'h0010_0040, 4'hF);
        h.apb.expect_error(1'b1, REG_GAMMA_BASE, 32'd0, 4'hF);
        h.apb.expect_error(1'b1, REG_Y_BASE_LO, 32'h0, 4'hF);
        h.wait_status(STATUS_BUSY, 1'b0, 200000);

        // Staging written after the commit must not reach a frame
        h.load_registers(2);
      end
    join
    h.wait_records(3, 400000);
  endtask

  // A frame aborted in its first rows between two good frames
  task automatic test_abort_early();
    h.set_bus_load();
    h.bring_up(0);
    h.send(0);
    h.sensor.short_line = 3;
    h.sensor.truncate_line = 3;
    h.send(1);
    h.send(2);
    h.wait_records(3, 400000);
  endtask

  // Detection to fault pair for a bus error and a malformed frame
  task automatic test_fault_latency();
    int unsigned bus_latency;
    int unsigned malformed_latency;
    h.set_bus_load();
    h.bring_up(0);

    // Bus error on the first Y burst
    h.mem.inject_error(h.scoreboard.plane_base(0, 0), RESP_SLVERR);
    h.send(0);
    h.wait_records(1, 400000);
    if (h.safety.measurements != 1) $fatal(1, "latency: no bus error detection was measured");
    bus_latency = h.safety.last_latency;
    h.send(1);
    h.wait_records(2, 400000);
    h.wait_pair_clear(2000);

    // Malformed frame: one long line in mid-frame
    h.sensor.long_line = 6;
    h.send(2);
    h.wait_records(3, 400000);
    if (h.safety.measurements != 2) $fatal(1, "latency: no malformed frame detection was measured");
    malformed_latency = h.safety.last_latency;
    h.send(3);
    h.wait_records(4, 400000);
    h.wait_pair_clear(2000);

    // The malformed beat is detected at the buffer output, which an empty
    // buffer reaches INGRESS_TRANSIT cycles after the input
    $display("latency: bus error response to fault pair %0d cycles (target 16)", bus_latency);
    $display(
        "latency: malformed beat at the input to fault pair %0d cycles, %0d from detection (target 16)",
        malformed_latency, malformed_latency - INGRESS_TRANSIT);
    if (bus_latency > 16) tb_error($sformatf("latency: bus error took %0d cycles", bus_latency));
    if (malformed_latency > 16 + INGRESS_TRANSIT)
      tb_error($sformatf(
               "latency: malformed frame took %0d cycles from the input", malformed_latency));
  endtask

  // Responses withheld past RESP_LIMIT, then released
  task automatic test_bvalid_withheld();
    logic [31:0] faults;
    h.set_bus_load();
    h.bring_up(0);
    fork
      h.send(0);
      begin
        wait (h.mem.aw_count != 0);
        h.mem.hold_b = 1;
        $display("memory: responses withheld from cycle %0d", h.cycle);
        repeat (4000) @(posedge h.clk);
        h.apb.read(REG_FAULT_STATUS, faults);
        if (!faults[klt_pkg::FLT_BUS_TIMEOUT])
          tb_error($sformatf("FAULT_STATUS %h lacks BUS_TIMEOUT after 4000 cycles", faults));
        if (h.scoreboard.records != 0) tb_error("a record was written while responses were held");
        h.mem.hold_b = 0;
        $display("memory: responses released at cycle %0d", h.cycle);
      end
    join
    h.wait_records(1, 400000);
    h.send(1);
    h.wait_records(2, 400000);
    h.wait_pair_clear(2000);
  endtask

  // A mid-line stall longer than the progress timeout, then clean frames
  task automatic test_midline_stall();
    h.set_bus_load();
    h.bring_up(0);
    h.sensor.stall_line   = 6;
    h.sensor.stall_cycles = 10000;
    h.send(0);
    h.wait_records(1, 400000);
    h.check_status_bit(REC_RECOVERY, 1'b1);
    h.apb.read_check(REG_FAULT_STATUS, 32'd1 << klt_pkg::FLT_PROGRESS,
                     32'd1 << klt_pkg::FLT_PROGRESS);
    h.send(1);
    h.send(2);
    h.wait_records(3, 400000);
    h.wait_pair_clear(2000);
  endtask

  // SLVERR on the last statistics burst, then a good frame
  task automatic test_stats_slverr();
    logic [39:0] base;
    h.set_bus_load();
    h.bring_up(0);
    base = h.scoreboard.slot_stats_base[0];
    h.mem.inject_error(base + 40'(STATS_BYTES - 1), RESP_SLVERR);
    h.send(0);
    h.wait_records(1, 400000);
    h.check_status_bit(REC_ABORTED, 1'b1);
    h.check_status_bit(REC_BUS_ERROR, 1'b1);
    h.check_status_bit(REC_STATS, 1'b0);
    h.send(1);
    h.wait_records(2, 400000);
    h.check_status_bit(REC_STATS, 1'b1);
    h.check_fault(klt_pkg::FLT_BUS_ERROR);
    if (h.mem.error_q.size() != 0)
      tb_error($sformatf("slverr: %0d injected errors never hit a burst", h.mem.error_q.size()));
    h.wait_pair_clear(2000);
  endtask

  // Statistics on back-to-back frames at minimum blanking; the grant waits
  // for the readout of the bank that the next frame fills
  task automatic test_stats_back_to_back();
    int unsigned frames;
    int unsigned held_pairs;
    int unsigned most_held;
    longint unsigned waited;
    longint unsigned longest_wait;
    frames = h.scoreboard.slots;
    h.set_bus_load();
    h.bring_up(0);
    h.sensor.line_blank = 2;
    void'($value$plusargs("LINE_BLANK=%d", h.sensor.line_blank));
    void'($value$plusargs("FRAME_BLANK=%d", h.sensor.frame_blank_cycles));
    most_held = 0;
    longest_wait = 0;
    fork
      for (int unsigned frame = 0; frame < frames; frame++) h.send(frame);
      for (int unsigned frame = 0; frame < frames; frame++) begin
        h.measure_grant(frame + 1, frame + 1, held_pairs, waited);
        if (held_pairs > most_held) most_held = held_pairs;
        if (waited > longest_wait) longest_wait = waited;
      end
    join
    h.wait_records(frames, 400000);
    $display("grant: at most %0d pairs held at a grant, longest wait %0d cycles", most_held,
             longest_wait);
    h.check_no_faults("after back-to-back frames with statistics");
  endtask

  // Write the words of changes_N.txt, the ones in which set N differs from
  // set N - 1
  task automatic load_changes(input int unsigned set);
    string file_name;
    int file;
    logic [15:0] addr;
    logic [31:0] data;
    file_name = $sformatf("%s/changes_%0d.txt", h.vector_directory, set);
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    while ($fscanf(
        file, "%h %h\n", addr, data
    ) == 2) begin
      h.apb.write(addr, data);
      $display("registers: %h written with %h for set %0d at cycle %0d", addr, data, set, h.cycle);
    end
    $fclose(file);
  endtask

  // A commit written after every grant, so that one is pending at every
  // frame end, with 3 idle cycles after each line and the least frame gap
  task automatic test_commit_every_frame();
    int unsigned frames;
    int unsigned widths[$];
    int unsigned held_pairs;
    int unsigned most_held;
    longint unsigned waited;
    longint unsigned longest_wait;
    longint unsigned gap;
    logic [31:0] status;
    frames = h.scoreboard.slots;
    h.set_bus_load();
    h.bring_up(0);
    h.sensor.line_blank = 3;
    most_held = 0;
    longest_wait = 0;
    fork
      for (int unsigned frame = 0; frame < frames; frame++) begin
        // Leave exactly the least gap from the last beat to the next SOF. The
        // sensor model idles one cycle fewer than the distance between them.
        h.load_input(frame);
        widths.push_back(h.sensor.width);
        h.sensor.frame_blank_cycles = 10 * (h.sensor.width / 2 + 3) + 600 - 1;
        h.frame_lines = h.sensor.height;
        h.send(frame);
      end
      for (int unsigned frame = 0; frame < frames; frame++) begin
        h.measure_grant(frame + 1, frame + 1, held_pairs, waited);
        if (held_pairs > most_held) most_held = held_pairs;
        if (waited > longest_wait) longest_wait = waited;

        // The grant waits for the commit, so it must have ended cleanly
        h.read_status(status);
        if (status[STATUS_BUSY] || status[STATUS_COMMIT_FAILED])
          tb_error($sformatf("commit: STATUS %h at the grant of frame %0d", status, frame + 1));
        if (frame + 1 == frames) break;

        // Change the next set and commit while this frame runs
        load_changes(frame + 1);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        h.read_status(status);
        if (!status[STATUS_BUSY] || h.sensor.frames_sent != frame)
          tb_error($sformatf(
                   "commit: not pending during frame %0d (STATUS %h, %0d frames sent)",
                   frame + 1,
                   status,
                   h.sensor.frames_sent
                   ));
        $display("commit: set %0d pending from cycle %0d, sensor in line %0d", frame + 1, h.cycle,
                 h.sensor.current_line);
      end
    join
    h.wait_records(frames, 100000);

    // Check the stimulus against the least blanking
    for (int unsigned frame = 0; frame + 1 < frames; frame++) begin
      gap = h.sof_cycle[frame+1] - h.last_beat[frame];
      if (gap != 10 * (widths[frame] / 2 + 3) + 600)
        tb_error($sformatf("sensor: %0d cycles from frame %0d to the next SOF", gap, frame + 1));
    end

    $display("grant: at most %0d pairs held at a grant, longest wait %0d cycles", most_held,
             longest_wait);
    $display("figure: elastic buffer peak %0d of %0d pairs", h.eb_peak, EB_PAIRS);
    if (h.safety.rises != 0) tb_error($sformatf("fault pair raised %0d times", h.safety.rises));
    h.check_bursts_complete("after the last record");
    h.check_no_faults("after a commit at every frame end");
  endtask

  // Frames at the maximum width in 4,400-pixel line timing
  task automatic test_wide_frames();
    int unsigned frames;
    frames = h.scoreboard.slots;
    h.set_bus_load();
    h.sensor.line_blank = FULL_LINE_BLANK;
    h.bring_up(0);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      if (frame != 0) begin
        h.load_registers(frame);
        h.commit();
      end
      h.send(frame);
      h.wait_records(frame + 1, 400000);
    end
    h.check_no_faults("after full-width frames");
  endtask

  // A line one pixel short followed at once by SOF at full width while a
  // commit is pending; the commit runs while the next SOF waits
  task automatic test_wide_short_line_commit();
    int unsigned held_pairs;
    longint unsigned waited;
    logic [31:0] faults;
    h.set_bus_load();
    h.sensor.line_blank = FULL_LINE_BLANK;
    h.bring_up(0);
    fork
      begin
        h.sensor.short_line = 10;
        h.sensor.truncate_line = 10;
        h.send(0);
        h.send(1);
        h.send(2);
      end
      begin
        wait (h.sensor.current_line == 2);
        h.load_registers(1);
        h.apb.write(REG_CTRL, 32'd1 << CTRL_COMMIT);
        h.apb.read_check(REG_STATUS, 32'd1 << STATUS_BUSY, 32'd1 << STATUS_BUSY);
        $display("commit: pending from cycle %0d, sensor in line %0d", h.cycle,
                 h.sensor.current_line);
        h.measure_grant(2, 2, held_pairs, waited);
        $display("grant: %0d of %0d elastic buffer pairs held behind the SOF at the grant",
                 held_pairs, EB_PAIRS);
        wait (h.sensor.frames_sent == 2);
        $display("figure: elastic buffer peak %0d of %0d pairs up to the second frame's end",
                 h.eb_peak, EB_PAIRS);
        if (held_pairs >= EB_PAIRS)
          tb_error($sformatf("%0d pairs arrived before the grant", held_pairs));
      end
    join
    h.wait_records(3, 400000);
    h.apb.read(REG_FAULT_STATUS, faults);
    $display("faults: FAULT_STATUS %h", faults);
    if (faults != (32'd1 << klt_pkg::FLT_MALFORMED))
      tb_error($sformatf("FAULT_STATUS %h, expected MALFORMED alone", faults));
  endtask

  // Full-rate frames: 3840x2160 in 4400x2250 timing, statistics on, a
  // commit in the vertical blanking between the frames
  task automatic test_full_rate();
    int unsigned held_pairs[2];
    longint unsigned waited[2];
    longint unsigned commit_start;
    longint unsigned commit_end;
    logic [31:0] faults;
    h.set_bus_load();
    h.scoreboard.light = 1;
    h.mem.keep_bytes = 0;
    h.sensor.line_blank = FULL_LINE_BLANK;
    h.sensor.frame_blank_lines = FULL_RATE_FRAME_BLANK;
    h.bring_up(0);
    fork
      begin
        h.send(0);
        h.send(1);
      end
      begin
        h.measure_grant(1, 1, held_pairs[0], waited[0]);

        // Commit the second set once the first frame's last beat is in
        wait (h.sensor.frames_sent == 1);
        commit_start = h.cycle;
        h.load_registers(1);
        h.commit();
        commit_end = h.cycle;
        $display("commit: written at cycle %0d, done at cycle %0d", commit_start, commit_end);
        if (h.sensor.sofs_sent != 1) tb_error("commit: not done within the vertical blanking");
        h.measure_grant(2, 2, held_pairs[1], waited[1]);
      end
      begin
        h.wait_records(1, 12_000_000);
        $display("progress: first record at cycle %0d", h.cycle);
      end
    join
    h.wait_records(2, 12_000_000);
    h.apb.read(REG_FAULT_STATUS, faults);
    if (faults[klt_pkg::FLT_EB_OVERFLOW]) tb_error("input overflow: EB_OVERFLOW raised");
    if (faults != 32'd0) tb_error($sformatf("FAULT_STATUS %h after the full-rate frames", faults));
    $display("figure: cycles %0d", h.cycle);
    $display("figure: pairs held at the grants %0d and %0d of %0d", held_pairs[0], held_pairs[1],
             EB_PAIRS);
    $display("figure: elastic buffer peak %0d of %0d pairs", h.eb_peak, EB_PAIRS);
    $display("figure: outstanding bursts at most %0d of 16", h.mem.max_outstanding);
`ifdef KLT_TB_FULL_FRAME
    $display("figure: outstanding bursts inside the DMA at most %0d of 16", outstanding_peak);
    $display("figure: Y FIFO peak %0d of %0d words", y_fifo_peak, PLANE_FIFO_WORDS);
    $display("figure: UV FIFO peak %0d of %0d words", uv_fifo_peak, PLANE_FIFO_WORDS);
    $display("figure: statistics FIFO peak %0d of %0d words", stats_fifo_peak, STATS_FIFO_WORDS);
    if (y_fifo_peak == 0 || uv_fifo_peak == 0 || stats_fifo_peak == 0)
      tb_error("a DMA FIFO count never rose above 0");
`endif
    $display("figure: bursts %0d, beats %0d", h.mem.aw_count, h.mem.w_count);
  endtask

  // Staggered full-rate frames: stream N starts one frame period after
  // stream N - 1, and set 1 is committed in the blanking after stream 0
  task automatic test_hdr_full_rate();
    int unsigned exposures;
    longint unsigned period;
    longint unsigned record_limit;
    longint unsigned stream_start;
    int unsigned held_pairs[2];
    longint unsigned waited[2];
    longint unsigned commit_start;
    longint unsigned commit_end;
    logic [31:0] faults;
    h.set_bus_load();
    h.scoreboard.light = 1;
    h.mem.keep_bytes   = 0;
    h.load_params("params.txt");
    exposures = h.param("exposures");
    period = longint'(h.param("frame_cycles"));
    record_limit = 2 * period;
    $display("sensor: %0d exposures, %0d cycles a frame", exposures, period);
    h.bring_up(0);
    fork
      begin
        for (int unsigned frame = 0; frame < 2; frame++) begin
          if (frame != 0) h.wait_until(stream_start + period);
          stream_start = h.cycle;
          $display("sensor: stream %0d at cycle %0d", frame, h.cycle);
          h.sensor.send_stream($sformatf("%s/stream_%0d.hex", h.vector_directory, frame));
          $display("sensor: stream %0d sent, %0d lines, at cycle %0d", frame,
                   h.sensor.stream_lines, h.cycle);
        end
      end
      begin
        h.measure_grant(1, 1, held_pairs[0], waited[0]);

        // Commit the second set once the first frame's last beat is in
        wait (h.sensor.frames_sent == 1);
        commit_start = h.cycle;
        h.load_registers(1);
        h.commit();
        commit_end = h.cycle;
        $display("commit: written at cycle %0d, done at cycle %0d", commit_start, commit_end);
        if (h.sensor.sofs_sent != exposures)
          tb_error("commit: not done within the vertical blanking");
        h.measure_grant(exposures + 1, 2, held_pairs[1], waited[1]);
      end
      begin
        h.wait_records(1, record_limit);
        $display("progress: first record at cycle %0d", h.cycle);
      end
    join
    h.wait_records(2, record_limit);
    h.check_bursts_complete("after the last record");
    h.apb.read(REG_FAULT_STATUS, faults);
    if (faults[klt_pkg::FLT_EB_OVERFLOW]) tb_error("input overflow: EB_OVERFLOW raised");
    if (faults != 32'd0) tb_error($sformatf("FAULT_STATUS %h after the full-rate frames", faults));

    // Print the full-rate figures
    $display("figure: cycles %0d", h.cycle);
    $display("figure: pairs held at the grants %0d and %0d of %0d", held_pairs[0], held_pairs[1],
             EB_PAIRS);
    $display("figure: elastic buffer peak %0d of %0d pairs", h.eb_peak, EB_PAIRS);
    $display("figure: outstanding bursts at most %0d of 16", h.mem.max_outstanding);
`ifdef KLT_TB_FULL_FRAME
    $display("figure: outstanding bursts inside the DMA at most %0d of 16", outstanding_peak);
    $display("figure: Y FIFO peak %0d of %0d words", y_fifo_peak, PLANE_FIFO_WORDS);
    $display("figure: UV FIFO peak %0d of %0d words", uv_fifo_peak, PLANE_FIFO_WORDS);
    $display("figure: statistics FIFO peak %0d of %0d words", stats_fifo_peak, STATS_FIFO_WORDS);
    if (y_fifo_peak == 0 || uv_fifo_peak == 0 || stats_fifo_peak == 0)
      tb_error("a DMA FIFO count never rose above 0");
`endif
    $display("figure: bursts %0d, beats %0d", h.mem.aw_count, h.mem.w_count);
  endtask

  // Staggered streams and test frames from sends.txt, one send a line
  // (index, register set, records, test frame), with a commit wherever the
  // set changes
  task automatic test_hdr_streams();
    string path;
    int file;
    int unsigned index, set, frames, is_test, current, expected;
    h.set_bus_load();
    h.load_params("params.txt");
    path = {h.vector_directory, "/sends.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    current  = 0;
    expected = 0;
    h.bring_up(0);
    while ($fscanf(
        file, "%d %d %d %d\n", index, set, frames, is_test
    ) == 4) begin
      if (set != current) begin
        h.wait_records(expected, HDR_RECORD_LIMIT);
        h.load_registers(set);
        h.commit();
        current = set;
      end
      expected += frames;
      if (is_test != 0) begin
        h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
        $display("control: test frame of set %0d requested at cycle %0d", set, h.cycle);
        h.wait_records(expected, HDR_RECORD_LIMIT);
        h.check_test_record(1'b0);
      end else begin
        $display("sensor: stream %0d at cycle %0d", index, h.cycle);
        h.sensor.send_stream($sformatf("%s/stream_%0d.hex", h.vector_directory, index));
        $display("sensor: stream %0d sent, %0d lines, at cycle %0d", index, h.sensor.stream_lines,
                 h.cycle);
      end
    end
    $fclose(file);
    h.wait_records(expected, HDR_RECORD_LIMIT);
    h.check_bursts_complete("after the last record");
    h.check_faults_exactly(32'(h.param("faults")), "after the last record");
  endtask

  // Send kinds of sends.txt
  localparam int unsigned SEND_STREAM = 0;
  localparam int unsigned SEND_TEST = 1;
  localparam int unsigned SEND_RESTART = 2;

  // Tone mapping streams
  task automatic test_tone_streams();
    run_streams(1'b0);
  endtask

  // Noise filter streams: the tone format, and byte changes from pokes.txt,
  // one a line (records written, address, byte), each made once that many
  // records have been written. The memory keeps its bytes also in light
  // runs, because the filter reads them back.
  typedef struct {
    int unsigned records;
    logic [39:0] addr;
    logic [7:0]  value;
  } poke_t;

  poke_t pokes[$];
  int unsigned pokes_done = 0;

  task automatic load_pokes();
    string path;
    int file;
    int fields;
    poke_t poke;
    path = {h.vector_directory, "/pokes.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      fields = $fscanf(file, "%d %h %h\n", poke.records, poke.addr, poke.value);
      if (fields <= 0) break;
      if (fields != 3) $fatal(1, "%s: line %0d does not parse", path, pokes.size() + 1);
      if (pokes.size() != 0 && poke.records < pokes[$].records)
        $fatal(1, "%s: line %0d is out of record order", path, pokes.size() + 1);
      pokes.push_back(poke);
    end
    $fclose(file);
    $display("memory: %0d byte changes from %s", pokes.size(), path);
  endtask

  task automatic apply_pokes();
    logic [7:0] previous;
    foreach (pokes[index]) begin
      wait (h.scoreboard.records >= pokes[index].records);
      previous = h.mem.peek(pokes[index].addr);
      h.mem.poke(pokes[index].addr, pokes[index].value);
      pokes_done++;
      $display("memory: byte %h changed from %h to %h after %0d records, at cycle %0d",
               pokes[index].addr, previous, pokes[index].value, h.scoreboard.records, h.cycle);
    end
  endtask

  // Let the read quiet wait after reset pass before the first frame. It
  // lasts RESP_LIMIT cycles, and a filtered frame granted inside it holds
  // the pipeline until it ends, which at the reset limit of 65,535 cycles
  // overflows the elastic buffer with any frame over 1,024 pairs.
  task automatic wait_quiet();
    logic [31:0] limit;
    h.apb.read(REG_RESP_LIMIT, limit);
    $display("memory: reads wait %0d cycles after reset, until cycle %0d", limit[15:0],
             h.reset_end_cycle + limit[15:0] + 16);
    h.wait_until(h.reset_end_cycle + limit[15:0] + 16);
  endtask

  task automatic test_tnr_streams();
    load_pokes();
    fork
      apply_pokes();
    join_none
    run_streams(1'b1);
    for (int wait_cycle = 0; wait_cycle < 20000 && h.mem.pending() != 0; wait_cycle++)
      @(posedge h.clk);
    if (h.mem.pending() != 0)
      tb_error($sformatf(
               "axi read: %0d bursts still unanswered after the last record", h.mem.pending()));
    if (pokes_done != pokes.size())
      tb_error($sformatf(
               "%0d of %0d byte changes were never made", pokes.size() - pokes_done, pokes.size()));
    if (h.mem.order_errors != 0)
      tb_error($sformatf("%0d reads overtook a write of their bytes", h.mem.order_errors));

    // Show that the reads waited for write answers where the run says so
    if (h.params.exists("read_waits") && h.param("read_waits") != 0) begin
      $display("memory: %0d reads shown within %0d cycles of the write answer of their bytes",
               h.mem.waited_reads, h.mem.wait_window);
      if (h.mem.waited_reads == 0) tb_error("no read waited for the write answer of its bytes");
    end
  endtask

  // Streams from sends.txt, one send a line (index, register set, records,
  // kind): a sensor stream, a test-frame request or a stop and start, with
  // a commit wherever the set changes
  task automatic run_streams(input bit reads);
    string path;
    int file;
    int unsigned index, set, frames, kind, current, expected;
    h.set_bus_load();
    h.load_params("params.txt");
    if (h.param("light") != 0) begin
      h.scoreboard.light = 1;
      if (!reads) h.mem.keep_bytes = 0;
    end
    path = {h.vector_directory, "/sends.txt"};
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    current  = 0;
    expected = 0;
    h.bring_up(0);
    if (reads) wait_quiet();
    while ($fscanf(
        file, "%d %d %d %d\n", index, set, frames, kind
    ) == 4) begin
      if (set != current) begin
        h.wait_records(expected, HDR_RECORD_LIMIT);
        h.load_registers(set);
        h.commit();
        current = set;
      end
      expected += frames;
      case (kind)
        SEND_TEST: begin
          h.apb.write(REG_CTRL, 32'd1 << CTRL_TEST);
          $display("control: test sequence of %0d frames, set %0d, requested at cycle %0d", frames,
                   set, h.cycle);
          h.wait_records(expected, HDR_RECORD_LIMIT);
          $display("control: test sequence recorded at cycle %0d", h.cycle);
        end
        SEND_RESTART: begin
          h.wait_records(expected, HDR_RECORD_LIMIT);
          h.apb.write(REG_CTRL, 32'd1 << CTRL_STOP);
          h.wait_status(STATUS_RUNNING, 1'b0, 20000);
          $display("control: stopped at cycle %0d", h.cycle);
          h.start();
        end
        default: begin
          $display("sensor: stream %0d at cycle %0d", index, h.cycle);
          h.sensor.send_stream($sformatf("%s/stream_%0d.hex", h.vector_directory, index));
          $display("sensor: stream %0d sent, %0d lines, at cycle %0d", index,
                   h.sensor.stream_lines, h.cycle);
        end
      endcase
    end
    $fclose(file);
    h.wait_records(expected, HDR_RECORD_LIMIT);
    h.check_bursts_complete("after the last record");
    h.check_faults_exactly(32'(h.param("faults")), "after the last record");

    // Every run ends with a clean sensor frame, which clears the pair
    h.wait_pair_clear(2000);
  endtask

  initial begin
    h.begin_test();
    case (h.test_name)
      "frames": test_frames();
      "back_to_back_commit": test_back_to_back_commit();
      "minimum_blanking": test_minimum_blanking();
      "reset_midframe": test_reset_midframe();
      "reset_access": test_reset_access();
      "requests_meet": test_requests_meet();
      "short_line_sof": test_short_line_sof();
      "slverr_last_burst": test_slverr_last_burst();
      "staging_rewrite": test_staging_rewrite();
      "abort_early": test_abort_early();
      "fault_latency": test_fault_latency();
      "bvalid_withheld": test_bvalid_withheld();
      "midline_stall": test_midline_stall();
      "stats_slverr": test_stats_slverr();
      "stats_back_to_back": test_stats_back_to_back();
      "commit_every_frame": test_commit_every_frame();
      "wide_frames": test_wide_frames();
      "wide_short_line_commit": test_wide_short_line_commit();
      "full_rate": test_full_rate();
      "hdr_streams": test_hdr_streams();
      "hdr_full_rate": test_hdr_full_rate();
      "tone_streams": test_tone_streams();
      "tnr_streams": test_tnr_streams();
      default: $fatal(1, "unknown test %s", h.test_name);
    endcase
    h.end_test();
  end

endmodule
