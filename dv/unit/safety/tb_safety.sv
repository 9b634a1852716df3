// Safety manager unit testbench

module tb_safety;
  import klt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned PIPE_UNITS = 10;
  localparam int unsigned FAULT_UNITS = 12;
  localparam int unsigned DMA_UNIT = 6;
  localparam int unsigned TNR_UNIT = 11;
  localparam int unsigned PAIR_LIMIT = 16;
  localparam int unsigned RECOVERY_LIMIT = 1465;
  localparam int unsigned REPAIR_CYCLES = 40;
  localparam int unsigned LINES = 16;
  localparam int unsigned LINE_CYCLES = 40;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic flush;
  logic [PIPE_UNITS-1:0] unit_idle = '1;
  logic [FAULT_UNITS-1:0][FAULT_W-1:0] unit_fault = '0;
  logic [FAULT_UNITS-1:0][CORR_W-1:0] unit_corrected = '0;
  logic fault_p, fault_n, irq;
  logic frame_done;

  klt_seq_if seq ();
  klt_desc_if desc ();
  klt_ctl_if ctl ();
  klt_lines_if exposure_lines ();
  klt_tone_if tone ();
  klt_tnr_if tnr ();

  // Test sequence length and the tone unit's grid in use
  logic test_pair = 1'b0;
  logic grid_valid = 1'b0;
  logic [TONE_GRID_FRAME_W-1:0] grid_frame = '0;

  assign tone.grid_valid = grid_valid;
  assign tone.grid_frame = grid_frame;

  // Committed set as the register block shows it: a commit stages the next
  // values, and the shadow takes them at the next grant or test start
  geom_cfg_t geom_cfg = '0;
  geom_cfg_t geom_next = '0;
  dma_cfg_t dma_config = '0;
  dma_cfg_t dma_next = '0;
  logic tnr_enable = 1'b0;
  logic tnr_enable_next = 1'b0;
  logic commit_staged = 1'b0;

  // Reference outcome of the noise filter
  logic ref_done = 1'b0;
  logic ref_fail = 1'b0;
  logic read_error = 1'b0;

  // Line ends accepted at the sensor input
  logic input_line_end = 1'b0;

  assign tnr.ref_done   = ref_done;
  assign tnr.ref_fail   = ref_fail;
  assign tnr.read_error = read_error;

  klt_safety #(
      .PIPE_UNITS (PIPE_UNITS),
      .FAULT_UNITS(FAULT_UNITS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .test_pair     (test_pair),
      .geom          (geom_cfg),
      .dma_cfg       (dma_config),
      .tnr_enable    (tnr_enable),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .lines         (exposure_lines),
      .tone          (tone),
      .tnr           (tnr),
      .flush         (flush),
      .unit_idle     (unit_idle),
      .unit_fault    (unit_fault),
      .unit_corrected(unit_corrected),
      .input_line_end(input_line_end),
      .frame_done    (frame_done),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
  );

  always #1.5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, message);
    end
  endtask

  // Register block side
  logic start = 1'b0, stop = 1'b0, hold = 1'b0, commit_done = 1'b0, commit_failed = 1'b0;
  logic wdg_service = 1'b0;
  logic [4:0] irq_clear = '0;
  logic [FAULT_W-1:0] fault_clear = '0;
  logic [4:0] irq_enable = '0;
  safety_cfg_t safety_cfg;
  logic inj_arm = 1'b0;
  logic [1:0] inj_kind = '0;
  logic [7:0] inj_target = '0;
  logic [7:0] inj_bit = '0;
  logic repair_done = 1'b0;
  int unsigned repair_wait = 0;
  int unsigned repair_count = 0;

  assign ctl.start = start;
  assign ctl.stop = stop;
  assign ctl.hold = hold;
  assign ctl.init_busy = 1'b0;
  assign ctl.commit_done = commit_done;
  assign ctl.commit_failed = commit_failed;
  assign ctl.repair_done = repair_done;
  assign ctl.wdg_service = wdg_service;
  assign ctl.irq_clear = irq_clear;
  assign ctl.fault_clear = fault_clear;
  assign ctl.irq_enable = irq_enable;
  assign ctl.safety_cfg = safety_cfg;
  assign ctl.inj_arm = inj_arm;
  assign ctl.inj_kind = inj_kind;
  assign ctl.inj_target = inj_target;
  assign ctl.inj_bit = inj_bit;
  logic test_request = 1'b0;
  assign ctl.test_request = test_request;

  // Answer a repair request after a fixed time
  always @(posedge clk) begin
    repair_done <= 1'b0;
    if (!rst && ctl.repair) begin
      repair_wait  <= REPAIR_CYCLES;
      repair_count <= repair_count + 1;
    end else if (repair_wait == 1) begin
      repair_done <= 1'b1;
      repair_wait <= 0;
    end else if (repair_wait != 0) begin
      repair_wait <= repair_wait - 1;
    end
    if (ctl.inj_done) inj_arm <= 1'b0;
  end

  // Ingress model: primary frame counter and line counter
  logic [31:0] primary_frames = '0;
  logic [HEIGHT_W-1:0] lines = '0;
  logic sof_waiting = 1'b0;
  logic frame_end = 1'b0;
  logic frame_abort = 1'b0;
  int unsigned restart_count = 0;
  int unsigned drop_count = 0;
  int unsigned flush_count = 0;
  int unsigned grant_count = 0;
  int unsigned grant_cycle = 0;

  always @(posedge clk) begin
    if (rst) begin
      primary_frames <= '0;
    end else if (seq.count_load) begin
      primary_frames <= seq.count_value;
    end else if (seq.grant) begin
      primary_frames <= primary_frames + 1;
    end
    if (!rst && seq.restart) restart_count <= restart_count + 1;
    if (!rst && seq.drop) drop_count <= drop_count + 1;
    if (!rst && flush) flush_count <= flush_count + 1;
    if (!rst && seq.grant) begin
      grant_count <= grant_count + 1;
      grant_cycle <= cycle;
    end
  end

  // Merge unit model: lines of each exposure, cleared at a flush
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] exposure_count = '0;

  always @(posedge clk) begin
    if (!rst && flush) exposure_count <= '0;
  end

  assign exposure_lines.lines = exposure_count;

  assign seq.sof_waiting = sof_waiting;
  assign seq.frame_start = 1'b0;
  assign seq.frame_end = frame_end;
  assign seq.frame_abort = frame_abort;
  assign seq.frame_count = primary_frames;
  assign seq.line_count = lines;

  // Ingress model of the test frame source
  logic test_running = 1'b0;
  logic [31:0] test_dropped = 32'd0;
  int unsigned test_start_count = 0;
  int unsigned test_start_cycle = 0;
  assign seq.test_running = test_running;
  assign seq.test_dropped = test_dropped;

  always @(posedge clk) begin
    if (!rst && seq.test_start) begin
      test_start_count <= test_start_count + 1;
      test_start_cycle <= cycle;
      test_running <= 1'b1;
    end
    if (!rst && seq.test_start && seq.grant) begin
      errors++;
      $error("test start and grant in one cycle at cycle %0d", cycle);
    end
  end

  // DMA model: descriptors, records and completions
  logic desc_ready = 1'b1;
  logic status_ready = 1'b1;
  logic bus_error = 1'b0;
  logic [TAG_W-1:0] error_tag = '0;
  logic done = 1'b0;
  logic [TAG_W-1:0] done_tag = '0;
  logic done_aborted = 1'b0;
  logic [TAG_W-1:0] last_desc_tag;
  logic [31:0] last_desc_frame;
  logic last_desc_test;
  logic last_desc_second;
  int unsigned desc_count = 0;
  logic [TAG_W-1:0] last_status_tag;
  logic [31:0] last_status_corrected;
  logic [FAULT_W-1:0] last_status_faults;
  logic last_status_aborted;
  logic last_status_grid_valid;
  logic [TONE_GRID_FRAME_W-1:0] last_status_grid_frame;
  logic last_status_ref_used;
  logic last_status_ref_failed;
  logic last_status_read_error;
  int unsigned status_count = 0;
  int unsigned abort_count = 0;
  logic [TAG_W-1:0] last_abort_tag;

  assign desc.desc_ready = desc_ready;
  assign desc.status_ready = status_ready;
  assign desc.done = done;
  assign desc.done_tag = done_tag;
  assign desc.done_aborted = done_aborted;
  assign desc.bus_error = bus_error;
  assign desc.error_tag = error_tag;
  assign desc.idle = 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      // Outputs are not defined before the first reset edge
    end else if (desc.desc_valid && desc.desc_ready) begin
      last_desc_tag <= desc.desc_tag;
      last_desc_frame <= desc.desc_frame;
      last_desc_test <= desc.desc_test;
      last_desc_second <= desc.desc_test_second;
      desc_count <= desc_count + 1;
    end
    if (!rst && desc.status_valid && desc.status_ready) begin
      last_status_tag <= desc.status_tag;
      last_status_corrected <= desc.status_corrected;
      last_status_faults <= desc.status_faults;
      last_status_aborted <= desc.status_aborted;
      last_status_grid_valid <= desc.status_grid_valid;
      last_status_grid_frame <= desc.status_grid_frame;
      last_status_ref_used <= desc.status_ref_used;
      last_status_ref_failed <= desc.status_ref_failed;
      last_status_read_error <= desc.status_read_error;
      status_count <= status_count + 1;
    end
    if (!rst && desc.abort) begin
      abort_count <= abort_count + 1;
      last_abort_tag <= desc.abort_tag;
    end
  end

  // Frame end pulses against the records: with status_ready always high, a
  // record pushed in one cycle is taken in the next. A test sequence ends
  // with the record of its last frame, or at a restart.
  logic test_tags[1<<TAG_W];
  logic pair_first_tags[1<<TAG_W];
  logic frame_done_q = 1'b0;
  logic test_end_q = 1'b0;
  logic test_start_q = 1'b0;
  logic restart_q = 1'b0;
  logic sequence_open_q = 1'b0;
  logic test_armed = 1'b0;
  logic test_second = 1'b0;
  logic test_end_expected;
  int unsigned frame_done_count = 0;
  int unsigned test_end_count = 0;
  int unsigned ctl_grant_count = 0;

  always_comb begin
    if (desc.status_valid && test_tags[desc.status_tag] === 1'b1) begin
      test_end_expected = !pair_first_tags[desc.status_tag] || restart_q;
    end else begin
      test_end_expected = restart_q && sequence_open_q;
    end
  end

  always @(posedge clk) begin
    frame_done_q <= !rst && frame_done;
    test_end_q   <= !rst && seq.test_end;
    test_start_q <= !rst && seq.test_start;
    restart_q    <= !rst && seq.restart;
    if (rst) begin
      test_armed <= 1'b0;
      test_second <= 1'b0;
      sequence_open_q <= 1'b0;
    end else begin
      if (desc.desc_valid && desc.desc_ready) begin
        test_tags[desc.desc_tag] <= desc.desc_test;
        pair_first_tags[desc.desc_tag] <= desc.desc_test && !desc.desc_test_second && test_pair;
      end
      if (frame_done) frame_done_count <= frame_done_count + 1;
      if (seq.test_end) test_end_count <= test_end_count + 1;
      if (ctl.grant) ctl_grant_count <= ctl_grant_count + 1;
      if (seq.test_start) sequence_open_q <= 1'b1;
      else if (test_end_q) sequence_open_q <= 1'b0;
      if (frame_done_q !== (desc.status_valid && !desc.status_aborted)) begin
        errors++;
        $error("frame_done %b in the cycle before record valid %b aborted %b at cycle %0d",
               frame_done_q, desc.status_valid, desc.status_aborted, cycle);
      end
      if (test_end_q !== test_end_expected) begin
        errors++;
        $error("test_end %b in the cycle before record valid %b of tag %0d at cycle %0d",
               test_end_q, desc.status_valid, desc.status_tag, cycle);
      end

      // The tone unit sees grants and starts as they happen, and the test
      // sequence events one cycle later
      if (tone.grant !== seq.grant || tone.start !== ctl.start ||
          tone.test_start !== test_start_q || tone.test_end !== test_end_q) begin
        errors++;
        $error("tone events differ at cycle %0d", cycle);
      end
      if (seq.grant && tone.frame_count !== primary_frames + 1) begin
        errors++;
        $error("tone frame count %0d at a grant, expected %0d at cycle %0d", tone.frame_count,
               primary_frames + 1, cycle);
      end

      // The shadow set loads at a test start as at a grant, and no commit
      // may start before the test frame's grant
      if (ctl.grant !== (seq.grant || seq.test_start)) begin
        errors++;
        $error("ctl.grant %b with grant %b and test start %b at cycle %0d", ctl.grant, seq.grant,
               seq.test_start, cycle);
      end
      if (seq.test_start) begin
        test_armed  <= 1'b1;
        test_second <= 1'b0;
      end else if (seq.restart) begin
        test_armed  <= 1'b0;
        test_second <= 1'b0;
      end else if (seq.grant) begin
        test_armed  <= test_armed && !test_second && test_pair;
        test_second <= test_armed && !test_second && test_pair;
      end
      if ((test_armed || seq.test_start) && ctl.commit_allow) begin
        errors++;
        $error("commit allowed between a test start and its last grant at cycle %0d", cycle);
      end
    end
  end

  // Frame and test sequence in flight as the tone unit must see them: a frame
  // from the cycle after its grant to its end (record or abort), a test
  // sequence from the cycle after its start to the cycle of its end
  logic frame_flight = 1'b0;
  logic test_flight = 1'b0;
  int unsigned flight_between_count = 0;
  int unsigned start_at_grant_count = 0;

  always @(posedge clk) begin
    if (rst) begin
      frame_flight <= 1'b0;
      test_flight  <= 1'b0;
    end else begin
      if (frame_done || desc.abort) frame_flight <= 1'b0;
      else if (seq.grant) frame_flight <= 1'b1;
      if (seq.test_start) test_flight <= 1'b1;
      else if (seq.test_end) test_flight <= 1'b0;

      if (tone.in_flight !== (frame_flight || test_flight)) begin
        errors++;
        $error("tone in flight %b with frame %b and test sequence %b at cycle %0d", tone.in_flight,
               frame_flight, test_flight, cycle);
      end
      if (tone.in_flight && test_flight && !frame_flight)
        flight_between_count <= flight_between_count + 1;
      if (seq.grant && ctl.start) start_at_grant_count <= start_at_grant_count + 1;
    end
  end

  // Pair monitor: dual rail never equal out of reset
  always @(posedge clk) begin
    if (!rst && fault_p == fault_n) begin
      errors++;
      $error("fault pair rails equal at cycle %0d", cycle);
    end
  end

  // Load a staged commit into the shadow at a grant or test start
  always @(posedge clk) begin
    if (!rst && ctl.grant && commit_staged) begin
      geom_cfg <= geom_next;
      dma_config <= dma_next;
      tnr_enable <= tnr_enable_next;
      commit_staged <= 1'b0;
    end
  end

  // Reference decision monitor: start one cycle after each grant, with the
  // bases of the set that the frame before wrote
  logic grant_q = 1'b0;
  logic last_use_ref = 1'b0;
  logic filter_tests = 1'b0;
  logic [31:0] last_start_frame = '0;
  int unsigned tnr_start_count = 0;
  logic [AXI_ADDR_W-1:0] expect_y_base;
  logic [AXI_ADDR_W-1:0] expect_uv_base;

  assign expect_y_base  = primary_frames[0] ? dma_config.y_base : dma_config.y_base2;
  assign expect_uv_base = primary_frames[0] ? dma_config.uv_base : dma_config.uv_base2;

  always @(posedge clk) begin
    grant_q <= !rst && seq.grant;
    if (!rst) begin
      if (tnr.start !== grant_q) begin
        errors++;
        $error("noise filter start %b, grant a cycle earlier %b at cycle %0d", tnr.start, grant_q,
               cycle);
      end
      if (tnr.start) begin
        tnr_start_count <= tnr_start_count + 1;
        last_use_ref <= tnr.use_ref;
        last_start_frame <= primary_frames;
        if (tnr.y_base !== expect_y_base || tnr.uv_base !== expect_uv_base) begin
          errors++;
          $error("reference bases %h %h for frame %0d, expected %h %h at cycle %0d", tnr.y_base,
                 tnr.uv_base, primary_frames, expect_y_base, expect_uv_base, cycle);
        end
      end
      if (tnr.use_ref && !(tnr_enable && dma_config.alternate)) begin
        errors++;
        $error("reference used without the enable and alternation at cycle %0d", cycle);
      end

      // Records keep their earlier form while the filter is off
      if (!filter_tests && desc.status_valid &&
          (desc.status_ref_used || desc.status_ref_failed || desc.status_read_error)) begin
        errors++;
        $error("reference bits in a record with the filter off at cycle %0d", cycle);
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Report a fault from unit 3 in one cycle
  task automatic report_fault(input int unsigned bit_index);
    @(negedge clk);
    unit_fault[3][bit_index] = 1'b1;
    @(negedge clk);
    unit_fault[3] = '0;
  endtask

  // Wait for the fault pair; returns the cycles since the report
  task automatic expect_pair_within(input int unsigned limit);
    int unsigned start_cycle;
    start_cycle = cycle;
    while (!(fault_p && !fault_n)) begin
      @(posedge clk);
      if (cycle - start_cycle > 100) break;
    end
    $display("  fault pair raised %0d cycles after the report", cycle - start_cycle + 1);
    check(fault_p && !fault_n && cycle - start_cycle + 1 <= limit, "fault pair latency");
  endtask

  // Report corrections from one unit in one cycle
  task automatic report_corrections(input int unsigned unit, input int unsigned count);
    @(negedge clk);
    unit_corrected[unit] = CORR_W'(count);
    @(negedge clk);
    unit_corrected[unit] = '0;
  endtask

  function automatic bit status_push_now();
    return dut.status_push;
  endfunction

  // Offer a SOF and wait for its grant
  task automatic offer_frame(output bit granted, input int unsigned limit = 200);
    int unsigned mark;
    int unsigned start_cycle;
    mark = grant_count;
    start_cycle = cycle;
    @(negedge clk);
    sof_waiting = 1'b1;
    while (grant_count == mark && cycle - start_cycle < limit) @(posedge clk);
    @(negedge clk);
    sof_waiting = 1'b0;
    granted = grant_count != mark;
  endtask

  // Run the lines of a granted frame; an optional stall in the middle
  task automatic run_lines(input int unsigned stall = 0, input int unsigned corrections = 0);
    @(negedge clk);
    unit_idle = '0;
    lines = '0;
    for (int unsigned line = 0; line < LINES; line++) begin
      repeat (LINE_CYCLES) @(negedge clk);
      if (line == LINES / 2) repeat (stall) @(negedge clk);
      if (line == 2 && corrections != 0) begin
        unit_corrected[1] = CORR_W'(corrections);
        @(negedge clk);
        unit_corrected[1] = '0;
      end
      if (!dut.frame_active_q) break;
      lines = lines + 1'b1;
    end
  endtask

  // Run the lines of a granted staggered frame, each exposure two line slots
  // behind the one before, with an optional stall in the first slot
  task automatic run_staggered(input int unsigned exposures, input int unsigned stall = 0);
    @(negedge clk);
    unit_idle = '0;
    lines = '0;
    exposure_count = '0;
    for (int unsigned slot = 0; slot < LINES + 2 * (exposures - 1); slot++) begin
      if (slot == 0) repeat (stall) @(negedge clk);
      for (int unsigned exposure = 0; exposure < exposures; exposure++) begin
        if (slot >= 2 * exposure && slot - 2 * exposure < LINES) begin
          repeat (LINE_CYCLES) @(negedge clk);
          if (!dut.frame_active_q) return;
          exposure_count[exposure] = exposure_count[exposure] + 1'b1;
          if (exposure == exposures - 1) lines = lines + 1'b1;
        end
      end
    end
  endtask

  function automatic bit exposure_copies_match();
    return dut.exposure_a_q == exposure_count && dut.exposure_b_q == exposure_count;
  endfunction

  // End the frame in the ingress and drain the units
  task automatic end_frame();
    @(negedge clk);
    frame_end = 1'b1;
    @(negedge clk);
    frame_end = 1'b0;
    repeat (20) @(negedge clk);
    unit_idle = '1;
    @(negedge clk);
    lines = '0;
  endtask

  // Complete the record of a tag at the DMA
  task automatic dma_done(input logic [TAG_W-1:0] tag, input bit aborted);
    @(negedge clk);
    done = 1'b1;
    done_tag = tag;
    done_aborted = aborted;
    @(negedge clk);
    done = 1'b0;
  endtask

  task automatic clean_frame(input int unsigned corrections = 0);
    bit granted;
    int unsigned mark;
    offer_frame(granted);
    check(granted, "clean frame not granted");
    mark = status_count;
    run_lines(0, corrections);
    end_frame();
    wait_cycles(3);
    check(status_count == mark + 1 && !last_status_aborted, $sformatf(
          "clean frame record: %0d records, aborted %b, faults %h",
          status_count - mark,
          last_status_aborted,
          last_status_faults
          ));
    dma_done(last_status_tag, 1'b0);
  endtask

  // Stage a commit for the next grant
  task automatic commit();
    @(negedge clk);
    commit_staged = 1'b1;
  endtask

  // Report a fault from a given unit in one cycle
  task automatic report_fault_from(input int unsigned unit, input int unsigned bit_index);
    @(negedge clk);
    unit_fault[unit][bit_index] = 1'b1;
    @(negedge clk);
    unit_fault[unit] = '0;
  endtask

  // Answer a write of a frame with an error response
  task automatic write_error(input logic [TAG_W-1:0] tag);
    @(negedge clk);
    bus_error = 1'b1;
    error_tag = tag;
    @(negedge clk);
    bus_error = 1'b0;
  endtask

  // Run a clean frame and check its reference decision and record bits
  task automatic ref_frame(input bit expect_ref, input string label);
    int unsigned starts;
    starts = tnr_start_count;
    clean_frame();
    $display("  %s: frame %0d, reference %s", label, last_start_frame,
             last_use_ref ? "used" : "not used");
    check(tnr_start_count == starts + 1, {label, ": no reference decision"});
    check(last_use_ref == expect_ref, $sformatf(
          "%s: use_ref %b, expected %b", label, last_use_ref, expect_ref));
    check(last_status_ref_used == expect_ref && !last_status_ref_failed && !last_status_read_error,
          $sformatf(
          "%s: record reference used %b, failed %b, read error %b",
          label,
          last_status_ref_used,
          last_status_ref_failed,
          last_status_read_error
          ));
  endtask

  // Bring the next frame to the given frame count parity
  task automatic align_parity(input bit odd);
    if (primary_frames[0] == odd) ref_frame(1'b0, "parity filler");
  endtask

  // Check the record of a frame aborted through its reference
  task automatic check_reference_abort(input logic [TAG_W-1:0] tag, input int unsigned flushes,
                                       input int unsigned drops, input string label);
    check(flush_count == flushes + 1 && drop_count == drops + 1, $sformatf(
          "%s: %0d flushes and %0d drops", label, flush_count - flushes, drop_count - drops));
    check(last_abort_tag == tag && last_status_tag == tag && last_status_aborted, {
          label, ": abort tag or record"});
    check(last_status_read_error && last_status_ref_used, $sformatf(
          "%s: record read error %b, reference used %b",
          label,
          last_status_read_error,
          last_status_ref_used
          ));
    check(!ctl.frame_active && !ctl.recovering, {label, ": frame still active or recovering"});
  endtask

  // End the run on the count of failed checks
  task automatic finish_run();
    if (errors != 0) $fatal(1, "tb_safety: %0d checks failed", errors);
    $display("PASS");
    $finish;
  endtask

  // Clear every FAULT_STATUS bit
  task automatic clear_fault_status();
    @(negedge clk);
    fault_clear = '1;
    @(negedge clk);
    fault_clear = '0;
  endtask

  // Report a fault from a unit in one cycle, with a malformed abort if asked,
  // and offer the next SOF in the cycle after it, when the registered
  // detection reaches the pair. With same_cycle the SOF comes with the report.
  task automatic grant_at_report(input int unsigned unit, input int unsigned bit_index,
                                 input bit abort, input bit same_cycle,
                                 output logic [TAG_W-1:0] tag);
    bit met;
    @(negedge clk);
    unit_fault[unit][bit_index] = 1'b1;
    frame_abort = abort;
    sof_waiting = same_cycle;
    #0.1 met = dut.grant;
    @(negedge clk);
    unit_fault[unit] = '0;
    frame_abort = 1'b0;
    unit_idle = '1;
    lines = '0;
    sof_waiting = !same_cycle;
    if (!same_cycle) #0.1 met = dut.grant && dut.pair_detect;
    @(negedge clk);
    sof_waiting = 1'b0;
    tag = dut.tag_q;
    check(met, "grant not in the intended cycle");
  endtask

  // Run the frame just granted to a clean record and answer it
  task automatic answer_clean(input logic [TAG_W-1:0] tag, input string label);
    run_lines();
    end_frame();
    wait_cycles(3);
    check(last_status_tag == tag && !last_status_aborted, {label, ": record not clean"});
    check(fault_p, {label, ": pair cleared before the record was answered"});
    dma_done(tag, 1'b0);
    wait_cycles(3);
  endtask

  // Meet a detection with a grant in each cycle of its way to the pair
  task automatic case_pair_grant_at_detect();
    bit granted;
    logic [TAG_W-1:0] tag;
    logic [TAG_W-1:0] next_tag;

    $display("test: malformed abort and the next grant a cycle later");
    offer_frame(granted);
    tag = dut.tag_q;
    @(negedge clk);
    unit_idle = '0;
    wait_cycles(100);
    grant_at_report(0, FLT_MALFORMED, 1'b1, 1'b0, next_tag);
    check(last_abort_tag == tag && last_status_tag == tag && last_status_aborted,
          "no aborted record for the malformed frame");
    dma_done(tag, 1'b1);
    answer_clean(next_tag, "frame granted after the abort");
    check(!fault_p && fault_n, "frame granted after the abort kept the pair");

    $display("test: fault report between frames and the next grant a cycle later");
    grant_at_report(3, FLT_BUS_TIMEOUT, 1'b0, 1'b0, tag);
    answer_clean(tag, "frame granted after the report");
    check(!fault_p && fault_n, "frame granted after the report kept the pair");

    $display("test: failed test frame report and a sensor grant a cycle later");
    grant_at_report(DMA_UNIT, FLT_TEST_FRAME, 1'b0, 1'b0, tag);
    answer_clean(tag, "sensor frame after the test frame report");
    check(!fault_p && fault_n, "sensor frame granted after the report kept the pair");

    $display("test: failed test frame report and a test grant a cycle later");
    pulse(test_request);
    wait_cycles(3);
    check(test_start_count == 1, "test frame not started");
    grant_at_report(DMA_UNIT, FLT_TEST_FRAME, 1'b0, 1'b0, tag);
    wait_cycles(2);
    check(last_desc_test, "grant after the test start without desc_test");
    answer_clean(tag, "test frame granted after the report");
    test_running = 1'b0;
    check(!fault_p && fault_n, "test frame granted after the report kept the pair");

    $display("test: fault report in the cycle of a grant");
    grant_at_report(3, FLT_BUS_TIMEOUT, 1'b0, 1'b1, tag);
    answer_clean(tag, "frame granted with the report");
    check(fault_p && !fault_n, "frame granted in the cycle of the report cleared the pair");
    clean_frame();
    wait_cycles(3);
    check(!fault_p && fault_n, "pair not dropped after the next clean frame");
  endtask

  // Upset a frame counter copy in the cycle of a grant whose advance toggles
  // the upset bit
  task automatic frame_upset_at_grant(input int unsigned target, input int unsigned bit_index);
    bit met;
    logic [31:0] count_before;
    logic [31:0] low_ones;
    logic [TAG_W-1:0] tag;
    int unsigned mark;

    low_ones = (32'd1 << bit_index) - 1;
    while ((primary_frames & low_ones) != low_ones) clean_frame();
    count_before = primary_frames;
    mark = repair_count;
    $display("test: frame counter copy %s upset at bit %0d by the grant from count %0d",
             target == 0 ? "A" : "B", bit_index, count_before);
    @(negedge clk);
    inj_arm = 1'b1;
    inj_kind = 2'd2;
    inj_target = 8'(target);
    inj_bit = 8'(bit_index);
    sof_waiting = 1'b1;
    #0.1 met = dut.grant && dut.counter_inject;
    @(negedge clk);
    sof_waiting = 1'b0;
    check(met, "upset not in the cycle of the grant");
    check((dut.frame_a_q ^ dut.frame_b_q) == 32'd1 << bit_index, $sformatf(
          "copies %h and %h after the upset", dut.frame_a_q, dut.frame_b_q));
    check((target == 0 ? dut.frame_b_q : dut.frame_a_q) == count_before + 1, "advance lost");
    tag = dut.tag_q;
    wait_cycles(5);
    check(repair_count == mark + 1 && ctl.fault_status[FLT_COUNTER] && !inj_arm,
          "upset at a grant not detected");
    check(last_abort_tag == tag && last_status_aborted, "no aborted record after the upset");
    while (ctl.recovering) @(posedge clk);
    check(
        primary_frames == count_before + 1 && dut.frame_a_q == count_before + 1 &&
          dut.frame_b_q == count_before + 1,
        "counters not outvoted");
    dma_done(tag, 1'b1);
    clean_frame();
    check(last_desc_frame == count_before + 2, $sformatf(
          "frame count %0d after the upset, expected %0d", last_desc_frame, count_before + 2));
    wait_cycles(3);
    check(repair_count == mark + 1 && !fault_p, "mismatch repeated or pair kept");
    clear_fault_status();
  endtask

  // Upset a line or exposure counter copy in the cycle in which its counter
  // moves, by one line or back to 0
  task automatic line_upset_at_advance(input int unsigned target, input int unsigned bit_index,
                                       input int unsigned count_before, input bit to_zero);
    bit granted;
    bit met;
    logic [TAG_W-1:0] tag;
    logic [HEIGHT_W-1:0] copy_a;
    logic [HEIGHT_W-1:0] copy_b;
    int unsigned exposure;
    int unsigned mark;

    exposure = target < 4 ? 0 : (target - 4) % 3;
    $display("test: %s upset at bit %0d as the counter moves from %0d to %0d",
             target < 4 ? $sformatf("line counter copy %s", target == 2 ? "A" : "B") : $sformatf
             ("exposure %0d counter copy %s", exposure, target < 7 ? "A" : "B"), bit_index,
             count_before, to_zero ? 0 : count_before + 1);
    mark = repair_count;
    offer_frame(granted);
    tag = dut.tag_q;
    @(negedge clk);
    unit_idle = '0;
    lines = '0;
    exposure_count = '0;
    repeat (count_before) begin
      repeat (LINE_CYCLES) @(negedge clk);
      if (target < 4) lines = lines + 1'b1;
      else exposure_count[exposure] = exposure_count[exposure] + 1'b1;
    end
    repeat (LINE_CYCLES) @(negedge clk);
    inj_arm = 1'b1;
    inj_kind = 2'd2;
    inj_target = 8'(target);
    inj_bit = 8'(bit_index);
    if (target < 4) lines = to_zero ? '0 : lines + 1'b1;
    else exposure_count[exposure] = to_zero ? '0 : exposure_count[exposure] + 1'b1;
    #0.1 met = dut.counter_inject && (target < 4 ? dut.line_moved : dut.exposure_moved[exposure]);
    @(negedge clk);
    copy_a = target < 4 ? dut.line_a_q : dut.exposure_a_q[exposure];
    copy_b = target < 4 ? dut.line_b_q : dut.exposure_b_q[exposure];
    check(met, "upset not in the cycle of the advance");
    check((copy_a ^ copy_b) == HEIGHT_W'(1) << bit_index, $sformatf(
          "copies %h and %h after the upset", copy_a, copy_b));
    wait_cycles(5);
    check(repair_count == mark + 1 && ctl.fault_status[FLT_COUNTER] && !inj_arm,
          "upset at an advance not detected");
    check(last_abort_tag == tag && last_status_aborted, "no aborted record after the upset");
    while (ctl.recovering) @(posedge clk);
    @(negedge clk);
    unit_idle = '1;
    lines = '0;
    dma_done(tag, 1'b1);
    clean_frame();
    clean_frame();
    wait_cycles(3);
    check(repair_count == mark + 1 && !fault_p, "mismatch repeated or pair kept");
    clear_fault_status();
  endtask

  // Meet an upset of every counter copy with its advance
  task automatic case_counter_upset_at_advance();
    for (int unsigned target = 0; target < 2; target++) begin
      for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
        frame_upset_at_grant(target, bit_index);
      end
    end
    line_upset_at_advance(2, 0, 0, 1'b0);
    line_upset_at_advance(2, 2, 3, 1'b0);
    line_upset_at_advance(3, 1, 1, 1'b0);
    line_upset_at_advance(3, 0, 5, 1'b1);
    for (int unsigned target = 4; target < 10; target++) begin
      line_upset_at_advance(target, target % 3, (1 << (target % 3)) - 1, 1'b0);
    end
  endtask

  // Upset copy A at a grant: the tone unit has the count before the flip and
  // the descriptor the count after it
  task automatic case_tone_grant_upset();
    int unsigned bits[4] = '{0, 1, 4, 31};
    foreach (bits[index]) begin
      bit met;
      logic [31:0] count_before;
      logic [31:0] tone_count;
      logic [TAG_W-1:0] tag;
      int unsigned mark;

      clean_frame();
      count_before = primary_frames;
      mark = repair_count;
      $display("test: copy A upset at bit %0d in the cycle of a grant from count %0d", bits[index],
               count_before);
      @(negedge clk);
      inj_arm = 1'b1;
      inj_kind = 2'd2;
      inj_target = 8'd0;
      inj_bit = 8'(bits[index]);
      sof_waiting = 1'b1;
      #0.1;
      met = dut.grant && dut.counter_inject;
      tone_count = tone.frame_count;
      @(negedge clk);
      sof_waiting = 1'b0;
      tag = dut.tag_q;
      wait_cycles(2);
      check(met && tone_count == count_before + 1, $sformatf(
            "tone count %0d at the grant, expected %0d", tone_count, count_before + 1));
      check(last_desc_frame == (tone_count ^ (32'd1 << bits[index])), $sformatf(
            "descriptor count %h, tone count %h", last_desc_frame, tone_count));
      wait_cycles(3);
      check(repair_count == mark + 1 && ctl.fault_status[FLT_COUNTER], "upset not detected");
      while (ctl.recovering) @(posedge clk);
      dma_done(tag, 1'b1);
      clean_frame();
      check(last_desc_frame == count_before + 2, "frame count after the upset");
      wait_cycles(3);
      check(!fault_p, "pair not dropped after the upset");
      clear_fault_status();
    end
  endtask

  // Drive a granted frame cycle by cycle: a line end at the sensor input at
  // each step of input_at and a line out of the buffer at each step of
  // output_at. Returns the first step with a progress timeout, or 0, and its
  // distance in cycles from the grant.
  task automatic drive_frame(input int unsigned input_at[$], input int unsigned output_at[$],
                             input int unsigned steps, output int unsigned timeout_step,
                             output int unsigned timeout_after);
    int unsigned input_index = 0;
    int unsigned output_index = 0;
    timeout_step = 0;
    timeout_after = 0;
    unit_idle = '0;
    lines = '0;
    for (int unsigned step = 1; step <= steps; step++) begin
      @(negedge clk);
      input_line_end = input_index < input_at.size() && input_at[input_index] == step;
      if (input_line_end) input_index++;
      if (output_index < output_at.size() && output_at[output_index] == step) begin
        lines = lines + 1'b1;
        output_index++;
      end
      #0.1;
      if (dut.progress_timeout && timeout_step == 0) begin
        timeout_step  = step;
        timeout_after = cycle - grant_cycle;
      end
      if (!dut.frame_active_q) break;
    end
    @(negedge clk);
    input_line_end = 1'b0;
  endtask

  // Line ends at the input every `gap` cycles, with one gap of stall_gap
  // after line 1, and the first pairs held in the pipeline until line 3 has
  // arrived. Each later line leaves the buffer 20 cycles after its end.
  task automatic held_frame_schedule(input int unsigned gap, input int unsigned stall_gap,
                                     output int unsigned input_at[$],
                                     output int unsigned output_at[$]);
    int unsigned at;
    input_at = {};
    output_at = {};
    at = 9;
    for (int unsigned line = 0; line < LINES; line++) begin
      input_at.push_back(at);
      at += line == 1 ? stall_gap : gap;
    end
    for (int unsigned line = 0; line < LINES; line++) begin
      output_at.push_back(line < 3 ? input_at[3] + 20 + line : input_at[line] + 20);
    end
  endtask

  // Time line ends at the sensor input against the progress limit
  task automatic case_progress_line_gap();
    localparam int unsigned LIMIT = 200;
    bit granted;
    logic [TAG_W-1:0] tag;
    int unsigned input_at[$];
    int unsigned output_at[$];
    int unsigned timeout_step;
    int unsigned timeout_after;
    int unsigned mark;

    safety_cfg.progress_limit = 24'(LIMIT);
    mark = repair_count;

    $display("test: input lines %0d cycles apart with the pipeline held longer", LIMIT);
    held_frame_schedule(LIMIT, LIMIT, input_at, output_at);
    offer_frame(granted);
    tag = dut.tag_q;
    drive_frame(input_at, output_at, output_at[LINES-1] + 5, timeout_step, timeout_after);
    check(timeout_step == 0, $sformatf("progress timeout at step %0d", timeout_step));
    end_frame();
    wait_cycles(3);
    check(
        repair_count == mark && last_status_tag == tag && !last_status_aborted &&
            !ctl.fault_status[FLT_PROGRESS],
        "frame with input lines within the limit aborted");
    dma_done(tag, 1'b0);

    $display("test: input lines with one gap of %0d cycles while the pipeline is held", LIMIT + 1);
    held_frame_schedule(LIMIT, LIMIT + 1, input_at, output_at);
    offer_frame(granted);
    tag = dut.tag_q;
    drive_frame(input_at, output_at, output_at[LINES-1] + 5, timeout_step, timeout_after);
    $display("  timeout at step %0d, the late line end at step %0d", timeout_step, input_at[2]);
    check(timeout_step == input_at[2], "timeout not at the end of the long gap");
    wait_cycles(3);
    check(
        repair_count == mark + 1 && ctl.fault_status[FLT_PROGRESS] && last_status_tag == tag &&
            last_status_aborted,
        "stall not detected");
    while (ctl.recovering) @(posedge clk);
    @(negedge clk);
    unit_idle = '1;
    lines = '0;
    dma_done(tag, 1'b1);
    clear_fault_status();

    $display("test: sensor line ends during a test frame");
    pulse(test_request);
    wait_cycles(3);
    offer_frame(granted);
    tag = dut.tag_q;
    input_at = {};
    for (int unsigned step = 50; step < 3 * LIMIT; step += 50) input_at.push_back(step);
    output_at = {};
    drive_frame(input_at, output_at, 3 * LIMIT, timeout_step, timeout_after);
    $display("  timeout %0d cycles after the grant", timeout_after);
    check(timeout_after == LIMIT + 1, "sensor line ends counted as progress of a test frame");
    wait_cycles(3);
    check(repair_count == mark + 2 && last_status_tag == tag && last_status_aborted,
          "stalled test frame not aborted");
    while (ctl.recovering) @(posedge clk);
    @(negedge clk);
    test_running = 1'b0;
    unit_idle = '1;
    lines = '0;
    dma_done(tag, 1'b1);
    clear_fault_status();
    safety_cfg.progress_limit = '0;
    clean_frame();
    wait_cycles(3);
    check(!fault_p, "pair not dropped after the progress cases");
  endtask

  initial begin
    bit granted;
    int unsigned start_cycle;
    int unsigned mark;
    logic [31:0] frames_before;
    logic [TAG_W-1:0] tag;
    int unsigned starts;
    string case_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_safety: seed %0d", seed);
    safety_cfg = '0;
    safety_cfg.wdg_close = 24'hFF_FFFF;

    // Reset
    $display("test: reset");
    repeat (3) begin
      @(posedge clk);
      #0.1 check(fault_p && !fault_n, "fault pair not at fault in reset");
    end
    @(negedge clk);
    rst = 1'b0;
    #0.1 check(!fault_p && fault_n, "fault pair not clear in the first cycle after reset");
    check(!seq.run && !ctl.running, "running after reset");
    check(ctl.commit_allow, "commit not allowed while idle");

    // Run one named case alone
    if ($value$plusargs("case=%s", case_name)) begin
      $display("tb_safety: case %s", case_name);
      pulse(start);
      case (case_name)
        "pair_grant_at_detect": case_pair_grant_at_detect();
        "counter_upset_at_advance": case_counter_upset_at_advance();
        "tone_grant_upset": case_tone_grant_upset();
        "progress_line_gap": case_progress_line_gap();
        default: check(1'b0, {"unknown case ", case_name});
      endcase
      finish_run();
    end

    // Stopped: no grant
    $display("test: stopped state");
    offer_frame(granted, 50);
    check(!granted, "grant while stopped");

    // Start and grant conditions
    $display("test: start and grant conditions");
    pulse(start);
    check(seq.run, "run not set by start");
    hold = 1'b1;
    offer_frame(granted, 50);
    check(!granted, "grant during a commit hold");
    hold = 1'b0;
    unit_idle[4] = 1'b0;
    offer_frame(granted, 50);
    check(!granted, "grant with a busy unit");
    unit_idle[4] = 1'b1;
    desc_ready   = 1'b0;
    offer_frame(granted, 50);
    check(!granted, "grant without desc_ready");
    desc_ready = 1'b1;

    // Normal frame
    $display("test: normal frame");
    irq_enable = 5'h1F;
    offer_frame(granted);
    check(granted, "frame not granted");
    wait_cycles(2);
    check(desc_count == 1 && last_desc_tag == 4'd1 && last_desc_frame == 32'd1, $sformatf(
          "descriptor tag %0d frame %0d", last_desc_tag, last_desc_frame));
    check(ctl.frame_active && !ctl.commit_allow, "frame not in flight");
    check(tone.in_flight, "tone unit not told of the frame in flight");
    run_lines(0, 3);
    end_frame();
    wait_cycles(3);
    check(!tone.in_flight, "tone unit told of a frame in flight after its end");
    check(
        status_count == 1 && last_status_tag == 4'd1 && !last_status_aborted &&
          last_status_corrected == 32'd3,
        $sformatf(
        "status record of a normal frame: %0d %0d %b %0d",
        status_count,
        last_status_tag,
        last_status_aborted,
        last_status_corrected
        ));
    check(ctl.corr_count == 32'd3, "CORR_COUNT");
    dma_done(4'd1, 1'b0);
    wait_cycles(3);
    check(ctl.irq_status[0] && irq, "FRAME_DONE interrupt");
    irq_clear = 5'h1F;
    @(negedge clk);
    irq_clear = '0;
    wait_cycles(2);
    check(!irq && ctl.irq_status == '0, "interrupt not cleared");

    // Malformed frame abort
    $display("test: malformed frame abort");
    mark = flush_count;
    offer_frame(granted);
    tag = dut.tag_q;
    fork
      run_lines();
      begin
        // Report the fault in the cycle of the abort, as the ingress does
        wait_cycles(100);
        @(negedge clk);
        frame_abort = 1'b1;
        unit_fault[0][FLT_MALFORMED] = 1'b1;
        @(negedge clk);
        frame_abort   = 1'b0;
        unit_fault[0] = '0;
      end
    join
    wait_cycles(3);
    check(flush_count == mark + 1 && drop_count == 0, "flush or drop for a malformed frame");
    check(last_abort_tag == tag && last_status_aborted && last_status_tag == tag, "abort record");
    check(last_status_faults[FLT_MALFORMED], $sformatf(
          "abort record faults %h without MALFORMED", last_status_faults));
    unit_idle = '1;
    dma_done(tag, 1'b1);
    wait_cycles(3);
    check(ctl.irq_status[1], "FRAME_ABORTED interrupt");

    // Bus error abort, and one for an older frame
    $display("test: bus error abort");
    clean_frame();
    offer_frame(granted);
    tag  = dut.tag_q;
    mark = flush_count;
    @(negedge clk);
    bus_error = 1'b1;
    error_tag = tag - 1'b1;
    @(negedge clk);
    bus_error = 1'b0;
    wait_cycles(2);
    check(flush_count == mark && ctl.frame_active, "bus error of an older frame aborted this one");
    @(negedge clk);
    bus_error = 1'b1;
    error_tag = tag;
    @(negedge clk);
    bus_error = 1'b0;
    wait_cycles(2);
    check(flush_count == mark + 1 && drop_count == 1 && last_abort_tag == tag && !ctl.frame_active,
          "bus error abort");
    dma_done(tag, 1'b1);

    // Fault pair latency, frame in flight, clean frame
    $display("test: fault pair");
    offer_frame(granted);
    tag = dut.tag_q;
    fork
      run_lines();
      begin
        wait_cycles(60);
        report_fault(FLT_BUS_TIMEOUT);
        expect_pair_within(PAIR_LIMIT);
      end
    join
    end_frame();
    dma_done(tag, 1'b0);
    wait_cycles(3);
    check(fault_p, "pair dropped by a frame in flight at the fault");
    check(ctl.fault_status[FLT_BUS_TIMEOUT], "FAULT_STATUS bit");
    clean_frame();
    wait_cycles(3);
    check(!fault_p && fault_n, "pair not dropped after a clean frame");

    // Masks and clears
    $display("test: masks and clears");
    safety_cfg.pair_mask[FLT_WATCHDOG] = 1'b1;
    safety_cfg.irq_mask[FLT_WATCHDOG] = 1'b1;
    irq_clear = 5'h1F;
    @(negedge clk);
    irq_clear = '0;
    report_fault(FLT_WATCHDOG);
    wait_cycles(PAIR_LIMIT);
    check(!fault_p && !ctl.irq_status[2] && ctl.fault_status[FLT_WATCHDOG], "masked fault");
    safety_cfg.pair_mask = '0;
    safety_cfg.irq_mask  = '0;
    @(negedge clk);
    fault_clear = 16'hFFFF;
    unit_fault[2][FLT_MALFORMED] = 1'b1;
    @(negedge clk);
    fault_clear   = '0;
    unit_fault[2] = '0;
    wait_cycles(2);
    check(ctl.fault_status == 16'(1 << FLT_MALFORMED), "clear and new fault in one cycle");
    check(ctl.irq_status[2], "FAULT interrupt");
    clean_frame();
    wait_cycles(2);
    check(!fault_p, "pair not dropped");

    // Recovery from each recovery-class fault
    for (int unsigned index = 0; index < 3; index++) begin
      int unsigned bit_index;
      bit_index = index == 0 ? FLT_EB_OVERFLOW : index == 1 ? FLT_ECC_DATA : FLT_ECC_CONFIG;
      $display("test: recovery from fault bit %0d", bit_index);
      offer_frame(granted);
      tag  = dut.tag_q;
      mark = restart_count;
      fork
        run_lines();
        begin
          wait_cycles(80);
          report_fault(bit_index);
          start_cycle = cycle;
          wait_cycles(3);
          check(restart_count == mark + 1 && ctl.recovering && !ctl.frame_active,
                "recovery did not start");
          check(last_abort_tag == tag && last_status_aborted, "recovery abort record");
          while (ctl.recovering) @(posedge clk);
          $display("  recovery returned to run after %0d cycles", cycle - start_cycle);
          check(cycle - start_cycle <= RECOVERY_LIMIT, "recovery bound");
        end
      join
      unit_idle = '1;
      dma_done(tag, 1'b1);
      clean_frame();
      clean_frame();
      wait_cycles(3);
      check(!fault_p, "pair not dropped after recovery");
    end

    // Review case 2: counter upsets in each copy
    for (int unsigned index = 0; index < 3; index++) begin
      $display("test: frame counter upset in copy %0d", index);
      frames_before = primary_frames;
      mark = repair_count;
      if (index < 2) begin
        @(negedge clk);
        inj_arm = 1'b1;
        inj_kind = 2'd2;
        inj_target = 8'(index);
        inj_bit = 8'd4;
      end else begin
        @(negedge clk);
        primary_frames[6] = !primary_frames[6];
      end
      wait_cycles(5);
      check(repair_count == mark + 1 && ctl.fault_status[FLT_COUNTER],
            "counter upset not detected");
      while (ctl.recovering) @(posedge clk);
      check(
          primary_frames == frames_before && dut.frame_a_q == frames_before &&
            dut.frame_b_q == frames_before,
          "counters not outvoted");
      clean_frame();
      check(last_desc_frame == frames_before + 1, "frame count after a counter upset");
      clean_frame();
      wait_cycles(3);
      check(repair_count == mark + 1, "counter mismatch repeated");
      check(!fault_p, "pair not dropped after a counter upset");
    end

    // Counter upset of a target that holds no counter
    $display("test: counter upset of an unlisted target");
    mark = repair_count;
    @(negedge clk);
    inj_arm = 1'b1;
    inj_kind = 2'd2;
    inj_target = 8'd10;
    inj_bit = 8'd1;
    wait_cycles(20);
    check(inj_arm && repair_count == mark, "counter upset of target 10 applied or acknowledged");
    @(negedge clk);
    inj_arm = 1'b0;

    // Line counter upsets in each copy
    for (int unsigned target = 2; target < 4; target++) begin
      $display("test: line counter upset in copy %0d", target - 2);
      mark = repair_count;
      @(negedge clk);
      inj_arm = 1'b1;
      inj_kind = 2'd2;
      inj_target = 8'(target);
      inj_bit = 8'd2;
      wait_cycles(5);
      check(repair_count == mark + 1, "line counter upset not detected");
      while (ctl.recovering) @(posedge clk);
      clean_frame();
      clean_frame();
      check(repair_count == mark + 1, "line mismatch repeated");
    end

    // Exposure counters of a staggered frame follow the merge unit, and a line
    // of any exposure counts as progress
    for (int unsigned exposures = 2; exposures <= MAX_EXPOSURES; exposures++) begin
      $display("test: staggered frame of %0d exposures", exposures);
      safety_cfg.progress_limit = 24'(LINE_CYCLES + 20);
      fault_clear = 16'hFFFF;
      @(negedge clk);
      fault_clear = '0;
      mark = repair_count;
      offer_frame(granted);
      check(granted, "staggered frame not granted");
      tag = dut.tag_q;
      run_staggered(exposures);
      wait_cycles(2);
      check(exposure_copies_match(), "exposure counter copies differ from the merge unit");
      end_frame();
      wait_cycles(3);
      check(repair_count == mark && !last_status_aborted && last_status_tag == tag,
            "staggered frame aborted");
      check(!ctl.fault_status[FLT_PROGRESS] && !ctl.fault_status[FLT_COUNTER], $sformatf(
            "staggered frame raised faults %h", ctl.fault_status));
      dma_done(tag, 1'b0);
    end

    $display("test: stall before the first line of a staggered frame");
    mark = repair_count;
    offer_frame(granted);
    tag = dut.tag_q;
    run_staggered(MAX_EXPOSURES, 300);
    wait_cycles(2);
    check(repair_count == mark + 1 && ctl.fault_status[FLT_PROGRESS],
          "stall of every exposure not detected");
    while (ctl.recovering) @(posedge clk);
    unit_idle = '1;
    dma_done(tag, 1'b1);
    safety_cfg.progress_limit = '0;
    fault_clear = 16'hFFFF;
    @(negedge clk);
    fault_clear = '0;
    clean_frame();
    clean_frame();
    wait_cycles(3);
    check(!fault_p, "pair not dropped after the staggered frames");

    // Exposure counter upsets in each copy, in the middle of a frame
    for (int unsigned target = 4; target < 10; target++) begin
      $display("test: exposure %0d counter upset in copy %s", (target - 4) % 3,
               target < 7 ? "A" : "B");
      mark = repair_count;
      offer_frame(granted);
      tag = dut.tag_q;
      fork
        run_staggered(MAX_EXPOSURES);
        begin
          wait_cycles(10 * LINE_CYCLES + 5);
          @(negedge clk);
          inj_arm = 1'b1;
          inj_kind = 2'd2;
          inj_target = 8'(target);
          inj_bit = 8'((3 * target) % HEIGHT_W);
          wait_cycles(5);
          check(repair_count == mark + 1 && ctl.fault_status[FLT_COUNTER] && !inj_arm,
                "exposure counter upset not detected");
          check(last_abort_tag == tag && last_status_aborted, "no abort record after the upset");
        end
      join
      while (ctl.recovering) @(posedge clk);
      check(exposure_count == '0 && exposure_copies_match(),
            "exposure counter copies not cleared with the merge unit");
      unit_idle = '1;
      dma_done(tag, 1'b1);
      clean_frame();
      clean_frame();
      wait_cycles(3);
      check(repair_count == mark + 1, "exposure mismatch repeated");
      check(!fault_p, "pair not dropped after an exposure counter upset");
      fault_clear = 16'hFFFF;
      @(negedge clk);
      fault_clear = '0;
    end

    // A merge unit counter that skips a line
    $display("test: exposure counter jump");
    mark = repair_count;
    offer_frame(granted);
    tag = dut.tag_q;
    fork
      run_staggered(MAX_EXPOSURES);
      begin
        wait_cycles(5 * LINE_CYCLES + 5);
        @(negedge clk);
        exposure_count[1] = exposure_count[1] + 2'd2;
        wait_cycles(4);
        check(repair_count == mark + 1 && ctl.fault_status[FLT_COUNTER],
              "exposure counter jump not detected");
      end
    join
    while (ctl.recovering) @(posedge clk);
    unit_idle = '1;
    dma_done(tag, 1'b1);
    clean_frame();
    clean_frame();
    wait_cycles(3);
    check(repair_count == mark + 1 && !fault_p, "exposure counter jump not recovered");

    // A recovery while stopping ends in stopped
    begin
      bit granted;
      $display("test: recovery while stopping");
      offer_frame(granted);
      check(granted, "frame before the stop not granted");
      pulse(stop);
      check(ctl.running, "stop with a frame in flight did not wait for it");
      mark = repair_count;
      report_fault(FLT_ECC_DATA);
      wait_cycles(5);
      check(repair_count == mark + 1, "recovery while stopping not started");
      while (ctl.recovering) @(posedge clk);
      wait_cycles(3);
      check(!ctl.running, "recovery with a stop pending did not end in stopped");
      pulse(start);
      clean_frame();
    end

    // An interrupt clear in the cycle of a new fault leaves the bit set
    $display("test: interrupt clear meets a new fault");
    @(negedge clk);
    unit_fault[3][FLT_ECC_BACKUP] = 1'b1;
    @(negedge clk);
    unit_fault[3] = '0;
    irq_clear = 5'b00100;
    @(negedge clk);
    irq_clear = '0;
    wait_cycles(2);
    check(ctl.irq_status[2], "interrupt clear won over a new fault");
    @(negedge clk);
    irq_clear   = 5'b00100;
    fault_clear = FAULT_W'(1) << FLT_ECC_BACKUP;
    @(negedge clk);
    irq_clear   = '0;
    fault_clear = '0;
    wait_cycles(3);

    // Progress timeout by a mid-line stall, and forced
    $display("test: progress timeout");
    safety_cfg.progress_limit = 24'd200;
    mark = repair_count;
    offer_frame(granted);
    tag = dut.tag_q;
    run_lines(300);
    wait_cycles(2);
    check(repair_count == mark + 1 && ctl.fault_status[FLT_PROGRESS], "stall not detected");
    while (ctl.recovering) @(posedge clk);
    unit_idle = '1;
    dma_done(tag, 1'b1);
    clean_frame();
    check(repair_count == mark + 1, "progress timeout on a clean frame");
    offer_frame(granted);
    tag = dut.tag_q;
    @(negedge clk);
    inj_arm  = 1'b1;
    inj_kind = 2'd3;
    wait_cycles(4);
    check(repair_count == mark + 2, "forced timeout");
    while (ctl.recovering) @(posedge clk);
    unit_idle = '1;
    dma_done(tag, 1'b1);
    safety_cfg.progress_limit = '0;
    clean_frame();
    clean_frame();

    // Watchdog window
    $display("test: watchdog");
    fault_clear = 16'hFFFF;
    @(negedge clk);
    fault_clear = '0;
    safety_cfg.wdg_open = 24'd100;
    safety_cfg.wdg_close = 24'd1000;
    safety_cfg.wdg_enable = 1'b1;
    for (int unsigned service = 0; service < 4; service++) begin
      wait_cycles(500);
      pulse(wdg_service);
    end
    wait_cycles(2);
    check(!ctl.fault_status[FLT_WATCHDOG], "service inside the window faulted");
    wait_cycles(50);
    pulse(wdg_service);
    wait_cycles(2);
    check(ctl.fault_status[FLT_WATCHDOG], "early service not detected");
    fault_clear = 16'hFFFF;
    @(negedge clk);
    fault_clear = '0;
    wait_cycles(1100);
    check(ctl.fault_status[FLT_WATCHDOG], "missed service not detected");
    safety_cfg.wdg_enable = 1'b0;
    clean_frame();
    wait_cycles(2);
    check(!fault_p, "pair not dropped after the watchdog test");

    // Commit interrupts
    $display("test: commit interrupts");
    pulse(commit_done);
    pulse(commit_failed);
    wait_cycles(2);
    check(ctl.irq_status[3] && ctl.irq_status[4] && irq, "commit interrupts");

    // Review case 6: a commit pending at an abort runs while the next SOF waits
    $display("test: pending commit after an aborted frame");
    offer_frame(granted);
    tag  = dut.tag_q;
    hold = 1'b1;
    fork
      run_lines();
      begin
        wait_cycles(60);
        check(!ctl.commit_allow, "commit allowed during a frame");
        pulse(frame_abort);
      end
    join
    unit_idle = '1;
    wait_cycles(2);
    check(ctl.commit_allow, "commit not allowed after the abort");
    mark = grant_count;
    fork
      offer_frame(granted, 900);
      begin
        wait_cycles(800);
        check(grant_count == mark, "grant during a commit hold");
        @(negedge clk);
        hold = 1'b0;
      end
    join
    check(granted, "no grant after the commit");
    dma_done(tag, 1'b1);
    run_lines();
    end_frame();
    dma_done(dut.tag_q, 1'b0);

    // Test frame requests
    $display("test: test frame request held, repeated and cancelled");
    check(!ctl.test_pending && test_start_count == 0, "test frame state before any request");
    test_dropped = 32'd5;
    @(negedge clk);
    check(ctl.test_dropped == 32'd5, "TEST_DROPPED not passed on");
    hold = 1'b1;
    pulse(test_request);
    wait_cycles(2);
    check(ctl.test_pending, "TEST_PENDING not set");
    pulse(test_request);
    wait_cycles(20);
    check(ctl.test_pending && test_start_count == 0, "test frame served during a commit hold");
    pulse(stop);
    wait_cycles(2);
    check(!ctl.test_pending && !seq.run, "STOP did not cancel the request");
    hold = 1'b0;
    wait_cycles(20);
    check(test_start_count == 0, "cancelled request served");

    $display("test: test frame request while stopped");
    pulse(test_request);
    wait_cycles(20);
    check(ctl.test_pending && test_start_count == 0, "test frame served while stopped");
    start_cycle = cycle;
    pulse(start);
    wait_cycles(3);
    check(test_start_count == 1 && !ctl.test_pending, "request not served after the start");
    $display("  served %0d cycles after the start", test_start_cycle - start_cycle);
    check(ctl.test_running, "TEST_RUNNING not passed on");

    $display("test: test frame grant and a request during the test frame");
    offer_frame(granted);
    check(granted, "test frame not granted");
    wait_cycles(2);
    check(last_desc_test, "test frame descriptor without desc_test");
    tag  = dut.tag_q;
    mark = test_start_count;
    fork
      run_lines();
      begin
        wait_cycles(50);
        pulse(test_request);
        wait_cycles(2);
        check(ctl.test_pending, "request during a test frame dropped");
      end
    join
    @(negedge clk);
    frame_end = 1'b1;
    @(negedge clk);
    frame_end = 1'b0;
    repeat (20) @(negedge clk);
    check(test_start_count == mark && ctl.test_pending,
          "test frame served before the units were idle");
    unit_idle   = '1;
    start_cycle = cycle;
    @(negedge clk);
    lines = '0;
    wait_cycles(3);
    check(test_start_count == mark + 1, "request during a test frame not served after it");
    $display("  served %0d cycles after the units went idle", test_start_cycle - start_cycle);
    check(test_start_cycle - start_cycle <= 3, "test frame not served at the first idle point");
    dma_done(tag, 1'b0);
    offer_frame(granted);
    wait_cycles(2);
    check(granted && last_desc_test, "second test frame without desc_test");
    run_lines();
    end_frame();
    dma_done(dut.tag_q, 1'b0);
    test_running = 1'b0;
    clean_frame();
    check(!last_desc_test, "sensor frame after a test frame has desc_test");

    $display("test: test start against a waiting sensor SOF");
    offer_frame(granted);
    tag = dut.tag_q;
    starts = test_start_count;
    fork
      run_lines();
      begin
        wait_cycles(50);
        pulse(test_request);
      end
    join
    @(negedge clk);
    frame_end = 1'b1;
    @(negedge clk);
    frame_end = 1'b0;
    repeat (20) @(negedge clk);
    sof_waiting = 1'b1;
    mark = grant_count;
    unit_idle = '1;
    start_cycle = cycle;
    while (grant_count == mark && cycle - start_cycle < 50) @(posedge clk);
    @(negedge clk);
    sof_waiting = 1'b0;
    lines = '0;
    wait_cycles(2);
    check(test_start_count == starts + 1 && grant_count == mark + 1, "test start or grant missing");
    check(test_start_cycle < grant_cycle, "waiting sensor SOF granted before the test start");
    check(last_desc_test, "grant after the test start without desc_test");
    dma_done(tag, 1'b0);
    tag = dut.tag_q;
    run_lines();
    end_frame();
    dma_done(tag, 1'b0);
    test_running = 1'b0;

    $display("test: test start cancelled by a recovery");
    desc_ready = 1'b0;
    starts = test_start_count;
    pulse(test_request);
    wait_cycles(10);
    check(test_start_count == starts, "test frame served without desc_ready");
    desc_ready = 1'b1;
    wait_cycles(3);
    check(test_start_count == starts + 1, "test frame not served after desc_ready");
    report_fault(FLT_ECC_DATA);
    wait_cycles(3);
    while (ctl.recovering) @(posedge clk);
    test_running = 1'b0;
    clean_frame();
    check(!last_desc_test, "grant after a recovery took the cancelled test mark");
    clean_frame();
    clean_frame();
    wait_cycles(3);
    check(!fault_p, "pair not dropped after the test frame cases");

    // A failed test frame keeps the pair at fault, and a sensor frame granted
    // before the DMA reported it still clears the pair
    $display("test: failed test frame and the fault pair");
    begin
      logic [TAG_W-1:0] sensor_tag;
      int unsigned done_mark;
      int unsigned end_mark;
      int unsigned grant_mark;
      starts = test_start_count;
      grant_mark = ctl_grant_count;
      pulse(test_request);
      wait_cycles(3);
      check(test_start_count == starts + 1 && ctl_grant_count == grant_mark + 1,
            "no shadow load at the test start");
      offer_frame(granted);
      check(granted && ctl_grant_count == grant_mark + 2, "test frame grant without a shadow load");
      wait_cycles(2);
      check(last_desc_test, "test frame descriptor without desc_test");
      tag = dut.tag_q;
      done_mark = frame_done_count;
      end_mark = test_end_count;
      run_lines();
      end_frame();
      wait_cycles(2);
      check(frame_done_count == done_mark + 1 && test_end_count == end_mark + 1,
            "no frame_done or test_end at the test frame's end");
      test_running = 1'b0;
      offer_frame(granted);
      check(granted, "sensor frame after the test frame not granted");
      sensor_tag = dut.tag_q;
      fork
        run_lines();
        begin
          wait_cycles(30);
          report_fault(FLT_TEST_FRAME);
          expect_pair_within(PAIR_LIMIT);
          dma_done(tag, 1'b0);
          wait_cycles(3);
          check(fault_p, "failed test frame cleared the pair");
        end
      join
      end_frame();
      check(test_end_count == end_mark + 1, "test_end at a sensor frame's end");
      dma_done(sensor_tag, 1'b0);
      wait_cycles(3);
      check(!fault_p && fault_n, "sensor frame granted after the test frame kept the pair");

      // Another fault clears every tag as before
      offer_frame(granted);
      sensor_tag = dut.tag_q;
      fork
        run_lines();
        begin
          wait_cycles(30);
          report_fault(FLT_TEST_FRAME);
          report_fault(FLT_BUS_TIMEOUT);
          expect_pair_within(PAIR_LIMIT);
        end
      join
      end_frame();
      dma_done(sensor_tag, 1'b0);
      wait_cycles(3);
      check(fault_p, "frame in flight at a bus timeout cleared the pair");
      clean_frame();
      wait_cycles(3);
      check(!fault_p, "pair not dropped after a clean frame");

      // A commit requested after the test start waits for the test frame,
      // which is granted in spite of the hold
      $display("test: commit requested between a test start and its grant");
      starts = test_start_count;
      pulse(test_request);
      wait_cycles(3);
      check(test_start_count == starts + 1, "test frame not started");
      hold = 1'b1;
      offer_frame(granted, 50);
      check(granted, "test frame grant held by a commit requested after the test start");
      tag = dut.tag_q;
      check(!ctl.commit_allow, "commit allowed during the test frame");
      run_lines();
      end_frame();
      dma_done(tag, 1'b0);
      test_running = 1'b0;
      wait_cycles(2);
      check(ctl.commit_allow, "commit not allowed after the test frame");
      offer_frame(granted, 50);
      check(!granted, "sensor frame granted during a commit hold");
      hold = 1'b0;
      wait_cycles(2);
      clean_frame();

      // An aborted test frame ends the drop window, but is no normal end
      $display("test: test frame aborted by a bus error");
      pulse(test_request);
      wait_cycles(3);
      offer_frame(granted);
      check(granted, "test frame not granted");
      tag = dut.tag_q;
      done_mark = frame_done_count;
      end_mark = test_end_count;
      @(negedge clk);
      unit_idle = '0;
      wait_cycles(40);
      @(negedge clk);
      bus_error = 1'b1;
      error_tag = tag;
      @(negedge clk);
      bus_error = 1'b0;
      wait_cycles(2);
      check(test_end_count == end_mark + 1 && frame_done_count == done_mark,
            "aborted test frame: test_end or frame_done wrong");
      check(last_status_aborted && last_status_tag == tag, "aborted test frame record");
      unit_idle = '1;
      dma_done(tag, 1'b1);
      test_running = 1'b0;
      done_mark = frame_done_count;
      clean_frame();
      check(frame_done_count == done_mark + 1 && test_end_count == end_mark + 1,
            "clean frame after the aborted test frame");
    end

    // Test frame pairs: both frames granted as test frames, one test end
    $display("test: test frame pair");
    begin
      int unsigned end_mark;
      logic [TAG_W-1:0] first_tag;
      test_pair = 1'b1;
      grid_valid = 1'b1;
      grid_frame = 24'hA5C3E1;
      starts = test_start_count;
      end_mark = test_end_count;
      pulse(test_request);
      wait_cycles(3);
      check(test_start_count == starts + 1, "pair not started");
      offer_frame(granted);
      wait_cycles(2);
      check(granted && last_desc_test && !last_desc_second, "first frame of a pair marked wrongly");
      first_tag = dut.tag_q;
      run_lines();
      end_frame();
      wait_cycles(2);
      check(
          last_status_tag == first_tag && last_status_grid_valid &&
              last_status_grid_frame == 24'hA5C3E1,
          "grid in use missing from the record");
      check(test_end_count == end_mark, "test_end after the first frame of a pair");
      check(!ctl.commit_allow, "commit allowed between the frames of a pair");
      dma_done(first_tag, 1'b0);
      mark = flight_between_count;
      wait_cycles(2);
      check(!ctl.frame_active && tone.in_flight && flight_between_count > mark,
            "tone unit not told of the test sequence between the frames of a pair");

      // Request a test while the pair runs, and hold a commit before the second grant
      pulse(test_request);
      hold = 1'b1;
      offer_frame(granted, 50);
      wait_cycles(2);
      check(granted && last_desc_test && last_desc_second,
            "second frame of a pair not granted through the hold, or marked wrongly");
      check(test_start_count == starts + 1, "request served inside a pair");
      tag = dut.tag_q;
      hold = 1'b0;
      grid_valid = 1'b0;
      run_lines();
      end_frame();
      wait_cycles(2);
      check(test_end_count == end_mark + 1, "no test_end after the second frame of a pair");
      check(last_status_tag == tag && !last_status_grid_valid && last_status_grid_frame == '0,
            "grid bits of a frame mapped without a grid");
      dma_done(tag, 1'b0);

      // The waiting request starts the next pair; a recovery between its frames ends it
      $display("test: test frame pair ended by a recovery between its frames");
      wait_cycles(3);
      check(test_start_count == starts + 2, "request made during a pair not served after it");
      offer_frame(granted);
      check(granted, "first frame of the next pair not granted");
      tag = dut.tag_q;
      run_lines();
      end_frame();
      dma_done(tag, 1'b0);
      check(test_end_count == end_mark + 1, "test_end after the first frame of a pair");
      report_fault(FLT_ECC_DATA);
      wait_cycles(3);
      check(test_end_count == end_mark + 2,
            "recovery between the frames of a pair gave no test_end");
      while (ctl.recovering) @(posedge clk);
      test_running = 1'b0;
      clean_frame();
      check(!last_desc_test && !last_desc_second, "sensor frame after a cut pair marked as test");

      $display("test: test frame pair ended by STOP between its frames");
      pulse(test_request);
      wait_cycles(3);
      check(test_start_count == starts + 3, "pair not started");
      offer_frame(granted);
      tag = dut.tag_q;
      run_lines();
      end_frame();
      dma_done(tag, 1'b0);
      mark = restart_count;
      pulse(stop);
      wait_cycles(3);
      check(restart_count == mark + 1 && test_end_count == end_mark + 3,
            "STOP between the frames of a pair gave no restart or test_end");
      offer_frame(granted, 50);
      check(!granted, "second frame of a pair granted after STOP");
      test_running = 1'b0;
      pulse(start);
      clean_frame();
      check(!last_desc_test, "sensor frame after a stopped pair marked as test");

      $display("test: test frame pair ended by a recovery in its first frame");
      pulse(test_request);
      wait_cycles(3);
      check(test_start_count == starts + 4, "pair not started");
      offer_frame(granted);
      tag = dut.tag_q;
      fork
        run_lines();
        begin
          wait_cycles(100);
          report_fault(FLT_ECC_DATA);
        end
      join
      unit_idle = '1;
      lines = '0;
      wait_cycles(3);
      check(last_status_tag == tag && last_status_aborted && test_end_count == end_mark + 4,
            "recovery in the first frame of a pair: record or test_end wrong");
      dma_done(tag, 1'b1);
      while (ctl.recovering) @(posedge clk);
      test_running = 1'b0;
      clean_frame();
      check(!last_desc_test, "sensor frame after a recovered pair marked as test");
      clean_frame();
      test_pair = 1'b0;
    end

    // Stop with a frame in flight
    $display("test: stop");
    offer_frame(granted);
    tag  = dut.tag_q;
    mark = restart_count;
    pulse(stop);
    check(seq.run, "stop ended the frame in flight");
    run_lines();
    end_frame();
    wait_cycles(2);
    check(!seq.run && restart_count == mark + 1, "not stopped after the frame");
    dma_done(tag, 1'b0);
    offer_frame(granted, 50);
    check(!granted, "grant after stop");

    // Corrections between frames, in flight, at a grant and at a frame end.
    // Units 6 and 8 (the DMA and the statistics readout) place their own
    // corrections in records, so only CORR_COUNT takes theirs.
    $display("test: correction accumulator");
    pulse(start);
    clean_frame();
    begin
      logic [31:0] corr_before;
      logic [TAG_W-1:0] first_tag;
      corr_before = ctl.corr_count;
      wait_cycles(5);
      report_corrections(1, 2);
      report_corrections(6, 5);
      report_corrections(8, 1);
      wait_cycles(5);

      // Report one in the grant cycle
      mark = status_count;
      @(negedge clk);
      sof_waiting = 1'b1;
      unit_corrected[1] = CORR_W'(1);
      #0.1 check(seq.grant, "grant not in the cycle of the report");
      @(negedge clk);
      sof_waiting = 1'b0;
      unit_corrected[1] = '0;
      first_tag = dut.tag_q;
      run_lines(0, 3);
      report_corrections(6, 4);
      report_corrections(8, 2);

      // Report one in the cycle before the frame end and seven in its cycle
      @(negedge clk);
      frame_end = 1'b1;
      @(negedge clk);
      frame_end = 1'b0;
      repeat (20) @(negedge clk);
      unit_corrected[1] = CORR_W'(1);
      @(negedge clk);
      unit_idle = '1;
      unit_corrected[1] = CORR_W'(7);
      #0.1 check(status_push_now(), "frame end not in the cycle of the report");
      @(negedge clk);
      unit_corrected[1] = '0;
      lines = '0;
      wait_cycles(3);
      check(
          status_count == mark + 1 && last_status_tag == first_tag &&
            last_status_corrected == 32'd7,
          $sformatf(
          "record of the frame: %0d corrections, expected 2 between frames, 1 at the grant, 3 in flight and 1 before the end",
          last_status_corrected
          ));
      dma_done(first_tag, 1'b0);

      // The report of the end cycle goes to the next frame granted
      clean_frame();
      check(last_status_corrected == 32'd7, $sformatf(
            "record of the next frame: %0d corrections, expected the 7 of the end cycle",
            last_status_corrected
            ));
      wait_cycles(3);
      check(ctl.corr_count == corr_before + 32'd26, $sformatf(
            "CORR_COUNT grew by %0d, expected 26", ctl.corr_count - corr_before));
    end
    pulse(stop);
    wait_cycles(5);

    // Noise filter reference rule, one condition at a time
    $display("test: reference rule");
    filter_tests = 1'b1;
    pulse(start);
    geom_next.width = 12'd64;
    geom_next.height = 12'd16;
    geom_next.bayer = BAYER_RGGB;
    dma_next.y_base = 40'h10_0000_0000;
    dma_next.uv_base = 40'h11_0000_0000;
    dma_next.y_base2 = 40'h12_0000_0000;
    dma_next.uv_base2 = 40'h13_0000_0000;
    dma_next.y_stride = 16'd64;
    dma_next.uv_stride = 16'd64;
    dma_next.format = FMT_NV12;
    dma_next.alternate = 1'b1;
    tnr_enable_next = 1'b1;
    commit();
    ref_frame(1'b0, "first frame after a start");
    ref_frame(1'b1, "second frame");
    ref_frame(1'b1, "third frame, the other set");

    $display("test: reference rule, enable and alternation");
    tnr_enable_next = 1'b0;
    commit();
    ref_frame(1'b0, "enable clear");
    tnr_enable_next = 1'b1;
    commit();
    ref_frame(1'b1, "enable set again, frame before passed through");
    dma_next.alternate = 1'b0;
    commit();
    ref_frame(1'b0, "alternation clear");
    dma_next.alternate = 1'b1;
    commit();
    ref_frame(1'b0, "alternation set again, frame before wrote set 0 only");
    ref_frame(1'b1, "alternation kept");

    $display("test: reference rule, a change of each key field");
    for (int unsigned field = 0; field < 9; field++) begin
      case (field)
        0: geom_next.width = geom_next.width + 12'd64;
        1: geom_next.height = geom_next.height + 12'd2;
        2: dma_next.format = FMT_P010;
        3: dma_next.y_stride = dma_next.y_stride + 16'd256;
        4: dma_next.uv_stride = dma_next.uv_stride + 16'd256;
        5: dma_next.y_base = dma_next.y_base + 40'h10;
        6: dma_next.uv_base = dma_next.uv_base ^ 40'h80_0000_0000;
        7: dma_next.y_base2 = dma_next.y_base2 + 40'h1_0000;
        default: dma_next.uv_base2 = dma_next.uv_base2 + 40'h10;
      endcase
      commit();
      ref_frame(1'b0, $sformatf("key field %0d changed", field));
      ref_frame(1'b1, $sformatf("key field %0d kept", field));
    end
    geom_next.bayer = BAYER_GBRG;
    dma_next.stats_base = 40'h20_0000_0000;
    dma_next.meta_base = 40'h21_0000_0000;
    dma_next.resp_limit = 16'd300;
    dma_next.stats_enable = 1'b1;
    commit();
    ref_frame(1'b1, "commit outside the key");

    $display("test: reference rule, starts, stops and recoveries");
    pulse(stop);
    wait_cycles(3);
    check(!seq.run, "not stopped");
    pulse(start);
    ref_frame(1'b0, "first frame after a stop and a start");
    ref_frame(1'b1, "second frame after the start");
    pulse(start);
    ref_frame(1'b0, "START written while running");
    ref_frame(1'b1, "frame after that");
    mark = repair_count;
    report_fault(FLT_ECC_DATA);
    wait_cycles(3);
    check(repair_count == mark + 1, "recovery between frames not started");
    while (ctl.recovering) @(posedge clk);
    ref_frame(1'b0, "first frame after a recovery between frames");
    ref_frame(1'b1, "second frame after the recovery");

    $display("test: reference rule, the frame before aborted or failed");
    offer_frame(granted);
    check(granted && last_use_ref, "frame before the malformed abort");
    tag = dut.tag_q;
    fork
      run_lines();
      begin
        wait_cycles(100);
        pulse(frame_abort);
      end
    join
    unit_idle = '1;
    lines = '0;
    wait_cycles(3);
    check(last_status_aborted && last_status_ref_used && !last_status_read_error,
          "malformed frame record with its reference bits");
    dma_done(tag, 1'b1);
    ref_frame(1'b0, "frame after a malformed frame");
    ref_frame(1'b1, "frame after that");
    ref_frame(1'b1, "frame whose plane write fails after its end");
    write_error(dut.tag_q);
    ref_frame(1'b0, "write error of the frame before known between frames");
    ref_frame(1'b1, "frame after that");
    report_fault_from(DMA_UNIT, FLT_BUS_TIMEOUT);
    ref_frame(1'b0, "overdue write response between frames");
    ref_frame(1'b1, "frame after that");

    // A write error of frame n-1 in the cycle of frame n's grant
    mark = status_count;
    tag  = dut.tag_q;
    @(negedge clk);
    sof_waiting = 1'b1;
    bus_error   = 1'b1;
    error_tag   = tag;
    #0.1 check(seq.grant, "grant not in the cycle of the write error");
    @(negedge clk);
    sof_waiting = 1'b0;
    bus_error   = 1'b0;
    check(tnr.start && !tnr.use_ref, "reference used after a write error at the grant");
    tag = dut.tag_q;
    run_lines();
    end_frame();
    wait_cycles(3);
    check(
        status_count == mark + 1 && last_status_tag == tag && !last_status_aborted &&
          !last_status_ref_used,
        "frame granted with a write error of the frame before");
    dma_done(tag, 1'b0);
    ref_frame(1'b1, "frame after that");

    $display("test: reference failed");
    irq_clear = 5'h1F;
    @(negedge clk);
    irq_clear = '0;
    offer_frame(granted);
    check(granted && last_use_ref, "frame with a failing reference not filtered");
    tag  = dut.tag_q;
    mark = repair_count;
    fork
      run_lines();
      begin
        wait_cycles(400);
        @(negedge clk);
        ref_done = 1'b1;
        ref_fail = 1'b1;
        unit_fault[TNR_UNIT][FLT_REF_CRC] = 1'b1;
        @(negedge clk);
        ref_done = 1'b0;
        ref_fail = 1'b0;
        unit_fault[TNR_UNIT] = '0;
      end
    join
    end_frame();
    wait_cycles(3);
    check(
        last_status_tag == tag && !last_status_aborted && last_status_ref_used &&
          last_status_ref_failed && !last_status_read_error,
        $sformatf(
        "record of a failed reference: aborted %b, used %b, failed %b, read error %b",
        last_status_aborted,
        last_status_ref_used,
        last_status_ref_failed,
        last_status_read_error
        ));
    check(last_status_faults[FLT_REF_CRC], "REF_CRC missing from the record's faults");
    check(ctl.fault_status[FLT_REF_CRC] && ctl.irq_status[2] && fault_p,
          "REF_CRC not in FAULT_STATUS, the interrupt or the pair");
    check(repair_count == mark && !ctl.recovering, "REF_CRC started a recovery");
    dma_done(tag, 1'b0);
    ref_frame(1'b0, "frame after a failed reference");
    offer_frame(granted);
    check(granted && last_use_ref, "frame with a passing reference not filtered");
    tag = dut.tag_q;
    fork
      run_lines();
      begin
        wait_cycles(400);
        pulse(ref_done);
      end
    join
    end_frame();
    wait_cycles(3);
    check(last_status_ref_used && !last_status_ref_failed, "record of a passing reference");
    dma_done(tag, 1'b0);
    ref_frame(1'b1, "frame after a passing reference");
    wait_cycles(3);
    check(!fault_p, "pair not dropped after the failed reference");

    // A failed reference reported in the cycle of the frame end
    offer_frame(granted);
    check(granted && last_use_ref, "frame failing at its end not filtered");
    tag = dut.tag_q;
    run_lines();
    @(negedge clk);
    frame_end = 1'b1;
    @(negedge clk);
    frame_end = 1'b0;
    repeat (20) @(negedge clk);
    unit_idle = '1;
    ref_done  = 1'b1;
    ref_fail  = 1'b1;
    #0.1 check(status_push_now(), "frame end not in the cycle of the reference outcome");
    @(negedge clk);
    ref_done = 1'b0;
    ref_fail = 1'b0;
    lines = '0;
    wait_cycles(3);
    check(last_status_tag == tag && !last_status_aborted && last_status_ref_failed,
          "reference failed in the cycle of the frame end missing from the record");
    dma_done(tag, 1'b0);
    ref_frame(1'b0, "frame after a reference failed at the end");
    ref_frame(1'b1, "frame after that");

    $display("test: reference rule, test sequences");
    test_pair = 1'b1;
    starts = test_start_count;
    pulse(test_request);
    wait_cycles(3);
    check(test_start_count == starts + 1, "test pair not started");
    offer_frame(granted);
    check(granted && !last_use_ref, "first test frame of a pair used a reference");
    tag = dut.tag_q;
    run_lines();
    end_frame();
    dma_done(tag, 1'b0);
    offer_frame(granted);
    check(granted && last_use_ref, "second test frame did not use the first");
    tag = dut.tag_q;
    run_lines();
    end_frame();
    wait_cycles(2);
    check(last_status_ref_used, "second test frame's record without reference used");
    dma_done(tag, 1'b0);
    test_running = 1'b0;
    test_pair = 1'b0;
    ref_frame(1'b0, "first live frame after a test pair");
    ref_frame(1'b1, "second live frame after a test pair");
    starts = test_start_count;
    pulse(test_request);
    wait_cycles(3);
    check(test_start_count == starts + 1, "single test frame not started");
    offer_frame(granted);
    check(granted && !last_use_ref, "single test frame used a reference");
    tag = dut.tag_q;
    run_lines();
    end_frame();
    dma_done(tag, 1'b0);
    test_running = 1'b0;
    ref_frame(1'b0, "first live frame after a single test frame");
    ref_frame(1'b1, "second live frame after a single test frame");

    // Enable and alternation switched on in one commit at an even and an odd frame
    for (int unsigned odd = 0; odd < 2; odd++) begin
      $display("test: enable and alternation switched on together at an %s frame",
               odd ? "odd" : "even");
      tnr_enable_next = 1'b0;
      dma_next.alternate = 1'b0;
      commit();
      ref_frame(1'b0, "filter off");
      align_parity(odd[0]);
      tnr_enable_next = 1'b1;
      dma_next.alternate = 1'b1;
      commit();
      ref_frame(1'b0, "switched on");
      check(last_start_frame[0] == odd[0], "switch-on at the wrong parity");
      ref_frame(1'b1, "frame after the switch-on");
    end

    $display("test: abort on a reference read error");
    offer_frame(granted);
    check(granted && last_use_ref, "frame before the read error not filtered");
    tag = dut.tag_q;
    mark = flush_count;
    starts = drop_count;
    fork
      run_lines();
      begin
        wait_cycles(200);
        @(negedge clk);
        read_error = 1'b1;
        unit_fault[TNR_UNIT][FLT_BUS_ERROR] = 1'b1;
        @(negedge clk);
        read_error = 1'b0;
        unit_fault[TNR_UNIT] = '0;
      end
    join
    wait_cycles(3);
    check_reference_abort(tag, mark, starts, "read error");
    @(negedge clk);
    unit_idle = '1;
    lines = '0;
    dma_done(tag, 1'b1);
    ref_frame(1'b0, "frame after a read error");
    ref_frame(1'b1, "frame after that");

    $display("test: abort on a write error of the reference frame");
    offer_frame(granted);
    check(granted && last_use_ref, "frame before the reference write error not filtered");
    tag = dut.tag_q;
    mark = flush_count;
    starts = drop_count;
    fork
      run_lines();
      begin
        wait_cycles(200);
        write_error(tag - 1'b1);
      end
    join
    wait_cycles(3);
    check_reference_abort(tag, mark, starts, "write error of the reference frame");
    @(negedge clk);
    unit_idle = '1;
    lines = '0;
    dma_done(tag, 1'b1);
    ref_frame(1'b0, "frame after that abort");

    // The same error in the cycle after the grant, with the decision, for a
    // frame whose predecessor read nothing
    mark   = flush_count;
    starts = drop_count;
    @(negedge clk);
    sof_waiting = 1'b1;
    #0.1 check(seq.grant, "grant not in the cycle of the SOF");
    @(negedge clk);
    sof_waiting = 1'b0;
    tag = dut.tag_q;
    check(tnr.start && tnr.use_ref, "frame not filtered");
    bus_error = 1'b1;
    error_tag = tag - 1'b1;
    @(negedge clk);
    bus_error = 1'b0;
    wait_cycles(2);
    check_reference_abort(tag, mark, starts, "reference write error at the decision");
    dma_done(tag, 1'b1);

    // No abort for a frame that reads no reference, whose predecessor did
    mark = flush_count;
    @(negedge clk);
    sof_waiting = 1'b1;
    #0.1 check(seq.grant, "grant not in the cycle of the SOF");
    @(negedge clk);
    sof_waiting = 1'b0;
    tag = dut.tag_q;
    check(tnr.start && !tnr.use_ref, "frame after an abort filtered");
    bus_error = 1'b1;
    error_tag = tag - 1'b1;
    @(negedge clk);
    bus_error = 1'b0;
    fork
      run_lines();
      begin
        wait_cycles(200);
        write_error(tag - 1'b1);
      end
    join
    end_frame();
    wait_cycles(3);
    check(flush_count == mark && !last_status_aborted && last_status_tag == tag,
          "write error of the frame before aborted a frame without a reference");
    dma_done(tag, 1'b0);
    ref_frame(1'b1, "frame after that");

    $display("test: recovery on a read order fault");
    offer_frame(granted);
    tag  = dut.tag_q;
    mark = repair_count;
    fork
      run_lines();
      begin
        wait_cycles(150);
        report_fault_from(TNR_UNIT, FLT_READ_ORDER);
        wait_cycles(3);
        check(repair_count == mark + 1 && ctl.recovering && ctl.fault_status[FLT_READ_ORDER],
              "READ_ORDER did not start a recovery");
        check(last_abort_tag == tag && last_status_aborted && !last_status_read_error,
              "READ_ORDER abort record");
      end
    join
    while (ctl.recovering) @(posedge clk);
    @(negedge clk);
    unit_idle = '1;
    lines = '0;
    dma_done(tag, 1'b1);
    ref_frame(1'b0, "frame after the read order recovery");
    ref_frame(1'b1, "frame after that");
    wait_cycles(3);
    check(!fault_p, "pair not dropped after the reference tests");
    fault_clear = 16'hFFFF;
    @(negedge clk);
    fault_clear = '0;

    // START in the cycle of a grant: the frame granted is not yet in flight
    $display("test: START in the cycle of a grant");
    begin
      bit met;
      int unsigned starts_at_grant;
      starts_at_grant = start_at_grant_count;
      mark = status_count;
      @(negedge clk);
      while (!dut.grant_ready) @(negedge clk);
      sof_waiting = 1'b1;
      start = 1'b1;
      #0.1 met = dut.grant && tone.start && !tone.in_flight;
      @(negedge clk);
      sof_waiting = 1'b0;
      start = 1'b0;
      check(met, "no grant with the START, or the frame granted seen in flight");
      check(tone.in_flight && seq.run, "frame granted with a START not in flight a cycle later");
      tag = dut.tag_q;
      run_lines();
      check(tone.in_flight, "frame granted with a START not in flight at its last line");
      end_frame();
      wait_cycles(3);
      check(
          !tone.in_flight && status_count == mark + 1 && last_status_tag == tag &&
                !last_status_aborted,
          "frame granted with a START: record or in flight after it");
      check(start_at_grant_count == starts_at_grant + 1, "START at a grant not counted");
      dma_done(tag, 1'b0);
    end

    // Reset in the middle of a frame, then start again
    $display("test: reset during a frame");
    pulse(start);
    offer_frame(granted);
    fork
      run_lines();
      begin
        wait_cycles(100);
        @(negedge clk);
        rst = 1'b1;
        wait_cycles(2);
        #0.1 check(fault_p && !fault_n && !seq.run, "outputs in reset");
        @(negedge clk);
        rst = 1'b0;
        #0.1 check(!fault_p && fault_n && !ctl.frame_active, "outputs after reset");
      end
    join
    unit_idle = '1;
    lines = '0;
    pulse(start);
    ref_frame(1'b0, "first frame after a reset");
    check(last_desc_frame == 32'd1, "frame count after reset");
    ref_frame(1'b1, "second frame after a reset");

    finish_run();
  end

endmodule
