// Safety manager

module klt_safety
  import klt_pkg::*;
#(
    parameter int unsigned                   PIPE_UNITS     = 10,
    parameter int unsigned                   FAULT_UNITS    = 12,
    // Units that count their own corrections in the frame records (the DMA
    // and the statistics readout in klt_isp)
    parameter logic        [FAULT_UNITS-1:0] RECORDED_UNITS = FAULT_UNITS'(9'b1_0100_0000)
) (
    input  logic                                            clk,
    input  logic                                            rst,
    input  logic                                            test_pair,
    input  geom_cfg_t                                       geom,
    input  dma_cfg_t                                        dma_cfg,
    input  logic                                            tnr_enable,
           klt_seq_if.ctrl                                  seq,
           klt_desc_if.ctrl                                 desc,
           klt_ctl_if.safety                                ctl,
           klt_lines_if.mon                                 lines,
           klt_tone_if.seq                                  tone,
           klt_tnr_if.seq                                   tnr,
    output logic                                            flush,
    input  logic             [ PIPE_UNITS-1:0]              unit_idle,
    input  logic             [FAULT_UNITS-1:0][FAULT_W-1:0] unit_fault,
    input  logic             [FAULT_UNITS-1:0][ CORR_W-1:0] unit_corrected,
    input  logic                                            input_line_end,
    output logic                                            frame_done,
    output logic                                            fault_p,
    output logic                                            fault_n,
    output logic                                            irq
);

  typedef enum logic [1:0] {
    RUN_STOPPED,
    RUN_RUNNING,
    RUN_STOPPING
  } run_e;

  localparam logic [FAULT_W-1:0] RECOVERY_FAULTS = FAULT_W'((1 << FLT_EB_OVERFLOW) |
      (1 << FLT_ECC_DATA) | (1 << FLT_ECC_CONFIG) | (1 << FLT_PROGRESS) | (1 << FLT_COUNTER) |
      (1 << FLT_READ_ORDER));
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned INJ_COUNTER = 2;
  localparam int unsigned INJ_TIMEOUT = 3;
  localparam logic [7:0] INJ_EXPOSURE_A = klt_regs_pkg::INJ_EXP_COUNTER_A;
  localparam logic [7:0] INJ_EXPOSURE_B = klt_regs_pkg::INJ_EXP_COUNTER_B;
  localparam logic [7:0] INJ_COUNTERS = klt_regs_pkg::INJ_EXP_COUNTER_END;
  localparam int unsigned STATUS_DEPTH = 2;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_FRAME_ABORTED = 1;
  localparam int unsigned IRQ_FAULT = 2;
  localparam int unsigned IRQ_COMMIT_DONE = 3;
  localparam int unsigned IRQ_COMMIT_FAILED = 4;
  localparam int unsigned CORR_SUM_W = CORR_W + $clog2(FAULT_UNITS + 1);

  run_e run_q;
  logic recovering_q;
  logic frame_active_q;
  logic frame_ended_q;
  logic [TAG_W-1:0] tag_q;
  logic desc_pending_q;
  logic grant_ready;
  logic grant;
  logic all_idle;
  logic normal_end;
  logic malformed_abort;
  logic bus_abort;
  logic recovery_start;
  logic restart;
  logic end_frame;
  logic status_push;
  logic reference_abort;
  logic ref_used;
  logic ref_failed;

  // Fault collection
  logic [FAULT_W-1:0] own_faults;
  logic [FAULT_W-1:0] detect_d, detect_q;
  logic [FAULT_W-1:0] fault_status_q;
  logic [4:0] irq_status_q;
  logic [4:0] irq_set;
  logic irq_q;
  logic pair_p_q, pair_n_q;
  logic [TAGS-1:0] clean_candidate_q;
  logic [TAGS-1:0] test_tag_q;
  logic pair_detect;
  logic pair_test_only;
  logic [31:0] corr_count_q;
  logic [CORR_SUM_W-1:0] corrected_sum;
  logic [CORR_SUM_W-1:0] corrected_q;
  logic [CORR_SUM_W-1:0] pipe_sum;
  logic [CORR_SUM_W-1:0] pipe_corrected_q;
  logic [31:0] frame_corrected_end;

  // Test frame request and sequence
  logic test_pending_q;
  logic test_armed_q;
  logic test_second_q;
  logic test_sequence_q;
  logic desc_test_q;
  logic desc_second_q;
  logic test_start;
  logic test_end;

  // Per-frame record
  logic [31:0] frame_corrected_q;
  logic [FAULT_W-1:0] frame_faults_q;

  // Redundant counters
  logic [31:0] frame_a_q, frame_b_q, frame_vote;
  logic [31:0] frame_a_next, frame_b_next;
  logic [HEIGHT_W-1:0] line_prev_q, line_a_q, line_b_q, line_vote;
  logic [HEIGHT_W-1:0] line_a_next, line_b_next;
  logic line_moved;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] exposure_prev_q, exposure_a_q, exposure_b_q;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] exposure_a_next, exposure_b_next, exposure_vote;
  logic [MAX_EXPOSURES-1:0] exposure_moved;
  logic exposure_mismatch;
  logic counter_mismatch;

  // Progress and watchdog
  logic [23:0] progress_q;
  logic progress_timeout;
  logic input_progress;
  logic [23:0] watchdog_q;
  logic watchdog_fault;
  logic forced_timeout;
  logic unused_inputs;

  // Gather detections of this cycle
  always_comb begin
    detect_d = own_faults;
    for (int unsigned unit = 0; unit < FAULT_UNITS; unit++) begin
      detect_d |= unit_fault[unit];
    end
    corrected_sum = '0;
    pipe_sum = '0;
    for (int unsigned unit = 0; unit < FAULT_UNITS; unit++) begin
      corrected_sum += CORR_SUM_W'(unit_corrected[unit]);
      if (!RECORDED_UNITS[unit]) begin
        pipe_sum += CORR_SUM_W'(unit_corrected[unit]);
      end
    end
  end

  always_comb begin
    own_faults = '0;
    own_faults[FLT_COUNTER] = counter_mismatch;
    own_faults[FLT_PROGRESS] = progress_timeout;
    own_faults[FLT_WATCHDOG] = watchdog_fault;
  end

  // Decide the frame events
  assign all_idle = &unit_idle;
  // A commit requested after a test start waits for the test frame's grant, so
  // that grant must not wait for the commit
  assign grant_ready = run_q == RUN_RUNNING && !recovering_q && !frame_active_q && all_idle &&
      (!ctl.hold || test_armed_q) && !desc_pending_q && desc.desc_ready && !recovery_start;
  assign grant = grant_ready && seq.sof_waiting && !test_start;
  assign recovery_start = |(detect_q & RECOVERY_FAULTS) && !recovering_q;
  assign malformed_abort = frame_active_q && seq.frame_abort && !recovery_start;
  assign bus_abort = frame_active_q && ((desc.bus_error && desc.error_tag == tag_q) ||
      reference_abort) && !recovery_start && !malformed_abort;
  assign normal_end = frame_active_q && frame_ended_q && all_idle && !recovery_start &&
      !malformed_abort && !bus_abort;
  assign end_frame = normal_end || malformed_abort || bus_abort ||
      (recovery_start && frame_active_q);

  // Step the run state and the frame in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      run_q <= RUN_STOPPED;
      recovering_q <= 1'b0;
      frame_active_q <= 1'b0;
      frame_ended_q <= 1'b0;
      tag_q <= '0;
      desc_pending_q <= 1'b0;
      desc_test_q <= 1'b0;
      desc_second_q <= 1'b0;
    end else begin
      case (run_q)
        RUN_STOPPED: if (ctl.start) run_q <= RUN_RUNNING;
        RUN_RUNNING: if (ctl.stop) run_q <= RUN_STOPPING;
        RUN_STOPPING: begin
          if (ctl.start) begin
            run_q <= RUN_RUNNING;
          end else if (!frame_active_q && !recovering_q) begin
            run_q <= RUN_STOPPED;
          end
        end
        default: run_q <= RUN_STOPPED;
      endcase

      if (grant) begin
        frame_active_q <= 1'b1;
        frame_ended_q <= 1'b0;
        tag_q <= tag_q + 1'b1;
        desc_pending_q <= 1'b1;
        desc_test_q <= test_armed_q;
        desc_second_q <= test_armed_q && test_second_q;
      end else if (desc_pending_q && desc.desc_ready) begin
        desc_pending_q <= 1'b0;
      end
      if (frame_active_q && seq.frame_end) begin
        frame_ended_q <= 1'b1;
      end
      if (end_frame) begin
        frame_active_q <= 1'b0;
      end

      if (recovery_start) begin
        recovering_q <= 1'b1;
      end else if (ctl.repair_done) begin
        recovering_q <= 1'b0;
      end
    end
  end

  // Drive the ingress, the units and the DMA
  assign seq.run = run_q != RUN_STOPPED;
  assign seq.grant = grant;
  assign restart = recovery_start || (run_q == RUN_STOPPING && !ctl.start && !frame_active_q &&
      !recovering_q);
  assign seq.restart = restart;
  assign seq.drop = bus_abort;
  assign seq.count_load = recovery_start;
  assign seq.count_value = frame_vote;
  assign flush = recovery_start || malformed_abort || bus_abort;

  assign desc.desc_valid = desc_pending_q;
  assign desc.desc_tag = tag_q;
  assign desc.desc_frame = frame_a_q;
  assign desc.desc_test = desc_test_q;
  assign desc.desc_test_second = desc_second_q;
  assign desc.abort = (recovery_start && frame_active_q) || malformed_abort || bus_abort;
  assign desc.abort_tag = tag_q;

  // Serve a test frame request where a grant could be given. A request written
  // between a start and the last grant of its sequence waits, so the grants
  // after a start are always the sequence's own.
  assign test_start = grant_ready && test_pending_q && !test_armed_q;
  assign seq.test_start = test_start;

  // End the sequence when its last frame has its record, or at a restart,
  // which also drops a frame the generator has not sent yet
  assign test_end = test_sequence_q && (restart || (status_push && desc_test_q && !test_armed_q));
  assign seq.test_end = test_end;

  always_ff @(posedge clk) begin
    if (rst) begin
      test_pending_q  <= 1'b0;
      test_armed_q    <= 1'b0;
      test_second_q   <= 1'b0;
      test_sequence_q <= 1'b0;
    end else begin
      if (ctl.stop) begin
        test_pending_q <= 1'b0;
      end else if (ctl.test_request) begin
        test_pending_q <= 1'b1;
      end else if (test_start) begin
        test_pending_q <= 1'b0;
      end

      // Stay armed after the first grant of a pair. The pair flag is read at
      // that grant because commits are held from the start until then.
      if (test_start) begin
        test_armed_q  <= 1'b1;
        test_second_q <= 1'b0;
      end else if (restart) begin
        test_armed_q  <= 1'b0;
        test_second_q <= 1'b0;
      end else if (grant) begin
        test_armed_q  <= test_armed_q && !test_second_q && test_pair;
        test_second_q <= test_armed_q && !test_second_q && test_pair;
      end

      if (test_start) begin
        test_sequence_q <= 1'b1;
      end else if (test_end) begin
        test_sequence_q <= 1'b0;
      end
    end
  end

  // Queue per-frame status records
  logic [STATUS_DEPTH-1:0][TAG_W-1:0] status_tag;
  logic [STATUS_DEPTH-1:0][31:0] status_corrected;
  logic [STATUS_DEPTH-1:0][FAULT_W-1:0] status_faults;
  logic [STATUS_DEPTH-1:0] status_aborted;
  logic [STATUS_DEPTH-1:0] status_grid_valid;
  logic [STATUS_DEPTH-1:0][TONE_GRID_FRAME_W-1:0] status_grid_frame;
  logic [STATUS_DEPTH-1:0] status_ref_used;
  logic [STATUS_DEPTH-1:0] status_ref_failed;
  logic [STATUS_DEPTH-1:0] status_read_error;
  logic [1:0] status_count_q;
  logic status_head_q;
  logic status_tail_q;
  logic status_pop;

  assign status_push = end_frame && status_count_q < 2'(STATUS_DEPTH);
  assign status_pop  = desc.status_valid && desc.status_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      status_count_q <= '0;
      status_head_q  <= 1'b0;
      status_tail_q  <= 1'b0;
    end else begin
      if (status_push) begin
        status_tail_q <= !status_tail_q;
      end
      if (status_pop) begin
        status_head_q <= !status_head_q;
      end
      status_count_q <= status_count_q + 2'(status_push) - 2'(status_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (status_push) begin
      status_tag[status_tail_q] <= tag_q;
      status_corrected[status_tail_q] <= frame_corrected_end;
      // The ingress raises MALFORMED in the cycle of its abort, a cycle before
      // detect_q holds it, so the reports of this cycle are taken as well.
      status_faults[status_tail_q] <= frame_faults_q | detect_q | detect_d;
      status_aborted[status_tail_q] <= !normal_end;
      status_grid_valid[status_tail_q] <= tone.grid_valid;
      status_grid_frame[status_tail_q] <= tone.grid_valid ? tone.grid_frame : '0;
      status_ref_used[status_tail_q] <= ref_used;
      status_ref_failed[status_tail_q] <= ref_failed;
      status_read_error[status_tail_q] <= reference_abort;
    end
  end

  // Tell the statistics unit and the ingress how the frame ended
  assign frame_done = status_push && normal_end;

  assign desc.status_valid = status_count_q != '0;
  assign desc.status_tag = status_tag[status_head_q];
  assign desc.status_corrected = status_corrected[status_head_q];
  assign desc.status_faults = status_faults[status_head_q];
  assign desc.status_aborted = status_aborted[status_head_q];
  assign desc.status_grid_valid = status_grid_valid[status_head_q];
  assign desc.status_grid_frame = status_grid_frame[status_head_q];
  assign desc.status_ref_used = status_ref_used[status_head_q];
  assign desc.status_ref_failed = status_ref_failed[status_head_q];
  assign desc.status_read_error = status_read_error[status_head_q];

  // Decide the noise filter reference
  klt_safety_ref u_ref (
      .clk            (clk),
      .rst            (rst),
      .geom           (geom),
      .dma_cfg        (dma_cfg),
      .tnr_enable     (tnr_enable),
      .tnr            (tnr),
      .grant          (grant),
      .tag            (tag_q),
      .count_odd      (frame_a_q[0]),
      .test_frame     (desc_test_q),
      .test_second    (desc_second_q),
      .test_armed     (test_armed_q),
      .frame_active   (frame_active_q),
      .frame_aborted  (end_frame && !normal_end),
      .restart_request(ctl.start || ctl.stop || recovery_start),
      .overdue        (detect_d[FLT_BUS_TIMEOUT]),
      .bus_error      (desc.bus_error),
      .error_tag      (desc.error_tag),
      .reference_abort(reference_abort),
      .ref_used       (ref_used),
      .ref_failed     (ref_failed)
  );

  // Count corrections and faults of the frame. The summed reports are
  // registered first, because they come straight from the decoders of
  // every unit; the record still takes the reports of its last cycle.
  // Corrections keep counting between frames and go to the next frame
  // granted, so the count restarts only after a frame end.
  assign frame_corrected_end = (frame_corrected_q > ~32'(pipe_corrected_q)) ? '1 :
      frame_corrected_q + 32'(pipe_corrected_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      corrected_q <= '0;
      pipe_corrected_q <= '0;
      frame_corrected_q <= '0;
      frame_faults_q <= '0;
      corr_count_q <= '0;
    end else begin
      corrected_q <= corrected_sum;
      pipe_corrected_q <= pipe_sum;
      frame_corrected_q <= end_frame ? '0 : frame_corrected_end;
      if (grant) begin
        frame_faults_q <= '0;
      end else if (frame_active_q) begin
        frame_faults_q <= frame_faults_q | detect_q;
      end
      corr_count_q <= (corr_count_q > ~32'(corrected_q)) ? '1 : corr_count_q + 32'(corrected_q);
    end
  end

  // Collect faults, interrupts and the fault pair
  assign pair_detect = |(detect_q & ~ctl.safety_cfg.pair_mask);
  assign pair_test_only = (detect_q & ~ctl.safety_cfg.pair_mask) == FAULT_W'(1 << FLT_TEST_FRAME);

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_FRAME_DONE] = desc.done && !desc.done_aborted;
    irq_set[IRQ_FRAME_ABORTED] = desc.done && desc.done_aborted;
    irq_set[IRQ_FAULT] = |(detect_q & ~ctl.safety_cfg.irq_mask);
    irq_set[IRQ_COMMIT_DONE] = ctl.commit_done;
    irq_set[IRQ_COMMIT_FAILED] = ctl.commit_failed;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      detect_q <= '0;
      fault_status_q <= '0;
      irq_status_q <= '0;
      irq_q <= 1'b0;
      pair_p_q <= 1'b0;
      pair_n_q <= 1'b1;
      clean_candidate_q <= '0;
      test_tag_q <= '0;
    end else begin
      detect_q <= detect_d;
      fault_status_q <= (fault_status_q & ~ctl.fault_clear) | detect_q;
      irq_status_q <= (irq_status_q & ~ctl.irq_clear) | irq_set;
      irq_q <= |(irq_status_q & ctl.irq_enable);

      // Mark the tags of test frames
      if (grant) begin
        test_tag_q[tag_q+1'b1] <= test_armed_q;
      end

      // A frame granted after the last fault may clear the pair. A failed test
      // frame bars the test frames only, because the DMA checks its record when
      // later frames may already have been granted. A grant in the cycle of a
      // registered detection came after the report, so it gets its bit too.
      if (pair_detect) begin
        pair_p_q <= 1'b1;
        pair_n_q <= 1'b0;
        clean_candidate_q <= pair_test_only ? clean_candidate_q & ~test_tag_q : '0;
      end else if (desc.done && !desc.done_aborted && clean_candidate_q[desc.done_tag]) begin
        pair_p_q <= 1'b0;
        pair_n_q <= 1'b1;
      end
      if (grant) begin
        clean_candidate_q[tag_q+1'b1] <= 1'b1;
      end
    end
  end

  // Show fault on both rails while in reset
  assign fault_p = rst || pair_p_q;
  assign fault_n = !rst && pair_n_q;
  assign irq = irq_q;

  // Keep the redundant counters
  always_comb begin
    frame_vote = (frame_a_q & frame_b_q) | (frame_a_q & seq.frame_count) |
        (frame_b_q & seq.frame_count);
    frame_a_next = grant ? frame_a_q + 1'b1 : frame_a_q;
    frame_b_next = grant ? frame_b_q + 1'b1 : frame_b_q;
    line_moved = seq.line_count != line_prev_q;
    line_a_next = line_a_q;
    line_b_next = line_b_q;
    if (line_moved) begin
      line_a_next = (seq.line_count == '0) ? '0 : line_a_q + 1'b1;
      line_b_next = (seq.line_count == '0) ? '0 : line_b_q + 1'b1;
    end
    line_vote = (line_a_next & line_b_next) | (line_a_next & seq.line_count) |
        (line_b_next & seq.line_count);
    counter_mismatch = !recovering_q && !recovery_start &&
        (frame_a_q != frame_b_q || frame_a_q != seq.frame_count ||
         line_a_q != line_b_q || line_a_q != line_prev_q || exposure_mismatch);
  end

  // Follow the exposure line counters of the merge unit
  always_comb begin
    exposure_mismatch = 1'b0;
    for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
      exposure_moved[exposure]  = lines.lines[exposure] != exposure_prev_q[exposure];
      exposure_a_next[exposure] = exposure_a_q[exposure];
      exposure_b_next[exposure] = exposure_b_q[exposure];
      if (exposure_moved[exposure]) begin
        exposure_a_next[exposure] = (lines.lines[exposure] == '0) ? '0 :
            exposure_a_q[exposure] + 1'b1;
        exposure_b_next[exposure] = (lines.lines[exposure] == '0) ? '0 :
            exposure_b_q[exposure] + 1'b1;
      end
      exposure_vote[exposure] = (exposure_a_next[exposure] & exposure_b_next[exposure]) |
          (exposure_a_next[exposure] & lines.lines[exposure]) |
          (exposure_b_next[exposure] & lines.lines[exposure]);
      exposure_mismatch |= exposure_a_q[exposure] != exposure_b_q[exposure] ||
          exposure_a_q[exposure] != exposure_prev_q[exposure];
    end
  end

  logic counter_inject;
  assign counter_inject = ctl.inj_arm && ctl.inj_kind == 2'(INJ_COUNTER) &&
      ctl.inj_target < INJ_COUNTERS;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_a_q <= '0;
      frame_b_q <= '0;
      line_prev_q <= '0;
      line_a_q <= '0;
      line_b_q <= '0;
      exposure_prev_q <= '0;
      exposure_a_q <= '0;
      exposure_b_q <= '0;
    end else begin
      line_prev_q <= seq.line_count;
      exposure_prev_q <= lines.lines;
      if (recovery_start) begin
        frame_a_q <= frame_vote;
        frame_b_q <= frame_vote;
        line_a_q <= line_vote;
        line_b_q <= line_vote;
        exposure_a_q <= exposure_vote;
        exposure_b_q <= exposure_vote;
      end else begin
        // Step every copy, flipping an armed one after its advance
        frame_a_q <= frame_a_next;
        frame_b_q <= frame_b_next;
        line_a_q  <= line_a_next;
        line_b_q  <= line_b_next;
        if (counter_inject) begin
          case (ctl.inj_target)
            8'd0: frame_a_q <= frame_a_next ^ (32'd1 << ctl.inj_bit[4:0]);
            8'd1: frame_b_q <= frame_b_next ^ (32'd1 << ctl.inj_bit[4:0]);
            8'd2: line_a_q <= line_a_next ^ HEIGHT_W'(1 << ctl.inj_bit[3:0]);
            8'd3: line_b_q <= line_b_next ^ HEIGHT_W'(1 << ctl.inj_bit[3:0]);
            default: ;
          endcase
        end

        // Step the exposure copies the same way
        for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
          exposure_a_q[exposure] <= exposure_a_next[exposure];
          exposure_b_q[exposure] <= exposure_b_next[exposure];
          if (counter_inject && ctl.inj_target == INJ_EXPOSURE_A + 8'(exposure)) begin
            exposure_a_q[exposure] <= exposure_a_next[exposure] ^ HEIGHT_W'(1 << ctl.inj_bit[3:0]);
          end
          if (counter_inject && ctl.inj_target == INJ_EXPOSURE_B + 8'(exposure)) begin
            exposure_b_q[exposure] <= exposure_b_next[exposure] ^ HEIGHT_W'(1 << ctl.inj_bit[3:0]);
          end
        end
      end
    end
  end

  // Time frame progress and the watchdog window
  assign forced_timeout = ctl.inj_arm && ctl.inj_kind == 2'(INJ_TIMEOUT) && frame_active_q &&
      !frame_ended_q;
  assign progress_timeout = (frame_active_q && !frame_ended_q && !recovering_q &&
      ctl.safety_cfg.progress_limit != '0 && progress_q >= ctl.safety_cfg.progress_limit) ||
      forced_timeout;
  assign watchdog_fault = ctl.safety_cfg.wdg_enable &&
      ((ctl.wdg_service && watchdog_q < ctl.safety_cfg.wdg_open) ||
       (!ctl.wdg_service && watchdog_q >= ctl.safety_cfg.wdg_close));

  // Count line ends at the sensor input as progress too, so that a pipeline
  // hold does not add to the gap. The ingress drops the sensor beats of a test
  // window, so those never count.
  assign input_progress = input_line_end && !seq.test_running;

  always_ff @(posedge clk) begin
    if (rst) begin
      progress_q <= '0;
      watchdog_q <= '0;
    end else begin
      if (grant || progress_timeout || line_moved || |exposure_moved || input_progress ||
          !frame_active_q) begin
        progress_q <= '0;
      end else if (progress_q != '1) begin
        progress_q <= progress_q + 1'b1;
      end
      if (!ctl.safety_cfg.wdg_enable || ctl.wdg_service || watchdog_fault) begin
        watchdog_q <= '0;
      end else if (watchdog_q != '1) begin
        watchdog_q <= watchdog_q + 1'b1;
      end
    end
  end

  assign ctl.inj_done  = (counter_inject && !recovery_start) || forced_timeout;

  // Lock and high injection bits are the register block's
  assign unused_inputs = ^{ctl.safety_cfg.lock, ctl.inj_bit[7:5]};

  // Tell the tone unit of grants, starts, frames in flight and test
  // sequences. The test events are registered because the tone unit's idle
  // follows them in the same cycle, and both depend on the idle inputs here.
  logic tone_test_start_q;
  logic tone_test_end_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      tone_test_start_q <= 1'b0;
      tone_test_end_q   <= 1'b0;
    end else begin
      tone_test_start_q <= test_start;
      tone_test_end_q   <= test_end;
    end
  end

  assign tone.grant = grant;
  assign tone.frame_count = frame_a_q + 1'b1;
  assign tone.start = ctl.start;
  assign tone.in_flight = frame_active_q || test_sequence_q;
  assign tone.test_start = tone_test_start_q;
  assign tone.test_end = tone_test_end_q;

  // Report to the register block
  // Load the shadow at a test start as at a grant, and hold commits until the
  // last grant of the test sequence, so the generator and the checker see one set
  assign ctl.commit_allow = !frame_active_q && all_idle && !grant && !recovering_q &&
      !recovery_start && !test_start && !test_armed_q;
  assign ctl.grant = grant || test_start;
  assign ctl.repair = recovery_start;
  assign ctl.running = run_q != RUN_STOPPED;
  assign ctl.recovering = recovering_q;
  assign ctl.frame_active = frame_active_q;
  assign ctl.frame_count = frame_a_q;
  assign ctl.corr_count = corr_count_q;
  assign ctl.irq_status = irq_status_q;
  assign ctl.fault_status = fault_status_q;

  assign ctl.test_pending = test_pending_q;
  assign ctl.test_running = seq.test_running;
  assign ctl.test_dropped = seq.test_dropped;

endmodule
