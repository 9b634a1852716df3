// Safety manager checks

module klt_safety_chk
  import klt_pkg::*;
#(
    parameter int unsigned RECOVERY_BOUND  = 1465,
    parameter int unsigned COUNTER_TARGETS = 10
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    fault_p,
    input logic                    fault_n,
    input logic      [FAULT_W-1:0] detect,
    input logic      [FAULT_W-1:0] pair_mask,
    input logic                    grant,
    input logic                    frame_active,
    input logic                    hold,
    input logic                    recovering,
    input logic                    desc_valid,
    input logic                    desc_ready,
    input logic      [  TAG_W-1:0] desc_tag,
    input logic                    status_valid,
    input logic                    status_ready,
    input logic      [  TAG_W-1:0] status_tag,
    input logic                    wdg_enable,
    input logic                    wdg_service,
    input logic      [       23:0] wdg_open,
    input logic      [       23:0] wdg_close,
    input logic                    wdg_fault,
    input logic                    test_start,
    input logic                    test_end,
    input logic                    test_pair,
    input logic                    desc_test,
    input logic                    desc_test_second,
    input logic      [       31:0] desc_frame,
    input logic                    tone_grant,
    input logic      [       31:0] tone_frame_count,
    input logic                    tone_in_flight,
    input logic                    end_frame,
    input logic                    status_push,
    input logic      [        1:0] run_state,
    input logic                    recovery_start,
    input logic                    repair_done,
    input logic      [FAULT_W-1:0] fault_clear,
    input logic      [        4:0] irq_set,
    input logic      [        4:0] irq_clear,
    input logic                    pipe_corrected,
    input logic                    counter_inject,
    input logic      [        7:0] inj_target,
    input logic      [        4:0] inj_bit,
    input logic                    forced_timeout,
    input logic                    exposure_progress,
    input logic                    counter_mismatch,
    input logic                    restart,
    input logic                    host_start,
    input logic                    host_stop,
    input logic      [  TAG_W-1:0] tag,
    input logic                    bus_error,
    input logic      [  TAG_W-1:0] error_tag,
    input logic                    frame_aborted,
    input logic                    reference_abort,
    input geom_cfg_t               geom,
    input dma_cfg_t                dma_cfg,
    input logic                    tnr_enable,
    input logic                    tnr_start,
    input logic                    tnr_use_ref,
    input logic                    ref_done,
    input logic                    ref_fail,
    input logic                    read_error
);

  // Rails differ out of reset and show fault in reset
  assert property (@(posedge clk) !rst |-> fault_p != fault_n);
  assert property (@(posedge clk) rst |-> fault_p && !fault_n);

  // An unmasked detection reaches the pair within 16 cycles
  assert property (@(posedge clk) disable iff (rst) |(detect & ~pair_mask) |-> ##[0:16] fault_p);

  // A test frame starts only where a grant could be given, and never with one
  assert property (@(posedge clk) disable iff (rst)
                   test_start |-> !grant && !frame_active && !hold && !recovering);

  // Only the first grant after a test start, and the second one of a pair,
  // carry the test mark
  logic test_started_q;
  logic test_second_q;
  logic test_sequence_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      test_started_q <= 1'b0;
      test_second_q  <= 1'b0;
    end else if (test_start) begin
      test_started_q <= 1'b1;
      test_second_q  <= 1'b0;
    end else if (grant) begin
      test_started_q <= test_started_q && !test_second_q && test_pair;
      test_second_q  <= test_started_q && !test_second_q && test_pair;
    end
  end

  assert property (@(posedge clk) disable iff (rst) grant |=> !desc_test || $past(test_started_q));

  a_test_second :
  assert property (@(posedge clk) disable iff (rst)
      grant |=> desc_test_second == (desc_test && $past(
      test_second_q
  )))
  else $error("second test frame of a pair marked wrongly");

  // Every test start has exactly one test end
  always_ff @(posedge clk) begin
    if (rst || test_end) test_sequence_q <= 1'b0;
    else if (test_start) test_sequence_q <= 1'b1;
  end

  a_test_end_once :
  assert property (@(posedge clk) disable iff (rst)
      (test_start |-> !test_sequence_q) and (test_end |-> test_sequence_q))
  else $error("test start and end out of step");

  // The tone unit sees every grant with the count the frame gets. An upset of
  // copy A at the grant flips one bit of the descriptor's count after the tone
  // unit has taken it.
  logic [31:0] copy_a_upset;

  assign copy_a_upset = counter_inject && inj_target == 8'd0 ? 32'd1 << inj_bit : '0;

  a_tone_grant :
  assert property (@(posedge clk) disable iff (rst)
      tone_grant == grant and (grant |=> desc_frame == $past(
      tone_frame_count ^ copy_a_upset
  )))
  else $error("tone unit grant or frame count differs from the descriptor");

  // The tone unit sees a frame in flight from the cycle after its grant to its
  // end, and a test sequence from the cycle after its start to its end
  logic frame_flight_q;

  always_ff @(posedge clk) begin
    if (rst || end_frame) frame_flight_q <= 1'b0;
    else if (grant) frame_flight_q <= 1'b1;
  end

  a_tone_in_flight :
  assert property (@(posedge clk) disable iff (rst)
      tone_in_flight == (frame_flight_q || test_sequence_q))
  else
    $error(
        "tone unit in flight %0d, frame %0d, test sequence %0d",
        $sampled(
            tone_in_flight
        ),
        $sampled(
            frame_flight_q
        ),
        $sampled(
            test_sequence_q
        )
    );

  // One frame at a time, never during a recovery, and never during a commit
  // hold unless the hold came after a test start
  assert property (@(posedge clk) disable iff (rst)
                   grant |-> !frame_active && (!hold || test_started_q) && !recovering);

  // Every frame end finds room for its record, so frame_done and test_end are
  // never lost
  assert property (@(posedge clk) disable iff (rst) end_frame |-> status_push);

  // Recovery returns to run within its bound
  assert property (@(posedge clk) disable iff (rst) $rose(
      recovering
  ) |-> ##[1:RECOVERY_BOUND] !recovering);

  // Descriptors and records hold until taken
  assert property (@(posedge clk) disable iff (rst)
                   desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_tag
  ));
  assert property (@(posedge clk) disable iff (rst)
                   status_valid && !status_ready |=> status_valid && $stable(
      status_tag
  ));

  // Count cycles since the last service, enable or watchdog fault
  logic [23:0] wdg_count_q;
  logic wdg_early;
  logic wdg_late;

  assign wdg_early = wdg_enable && wdg_service && wdg_count_q < wdg_open;
  assign wdg_late  = wdg_enable && !wdg_service && wdg_count_q >= wdg_close;

  always_ff @(posedge clk) begin
    if (rst || !wdg_enable || wdg_service || wdg_early || wdg_late) begin
      wdg_count_q <= '0;
    end else if (wdg_count_q != '1) begin
      wdg_count_q <= wdg_count_q + 1'b1;
    end
  end

  // Service inside the window never faults
  a_wdg_inside :
  assert property (@(posedge clk) disable iff (rst)
      wdg_enable && wdg_service && wdg_count_q >= wdg_open |-> !wdg_fault)
  else $error("watchdog serviced inside its window faulted");

  // Service before the window, or none by its close, always faults
  a_wdg_outside :
  assert property (@(posedge clk) disable iff (rst) wdg_early || wdg_late |-> wdg_fault)
  else $error("watchdog serviced outside its window did not fault");

  // No watchdog fault otherwise
  a_wdg_only :
  assert property (@(posedge clk) disable iff (rst) wdg_fault |-> wdg_early || wdg_late)
  else $error("watchdog fault without a missed window");

  localparam int unsigned FAULT_BITS = FLT_READ_ORDER + 1;
  localparam logic [1:0] STATE_STOPPED = 2'd0;
  localparam logic [1:0] STATE_RUNNING = 2'd1;
  localparam logic [1:0] STATE_STOPPING = 2'd2;

  // Every fault status bit raised
  for (genvar index = 0; index < FAULT_BITS; index++) begin : g_fault
    c_fault_raised :
    cover property (@(posedge clk) disable iff (rst) detect[index]);
  end

  // Counter upsets of every copy, and a forced timeout
  for (genvar target = 0; target < COUNTER_TARGETS; target++) begin : g_counter
    c_counter_upset :
    cover property (@(posedge clk) disable iff (rst) counter_inject && inj_target == 8'(target));
  end

  c_forced_timeout :
  cover property (@(posedge clk) disable iff (rst) forced_timeout);

  // Progress seen only on a longer exposure
  c_exposure_progress :
  cover property (@(posedge clk) disable iff (rst) exposure_progress);

  // An upset of any counter copy is seen in the next cycle
  a_upset_caught :
  assert property (@(posedge clk) disable iff (rst)
      counter_inject && !recovering && !recovery_start |=> counter_mismatch || recovery_start)
  else $error("counter upset of target %0d not caught", $past(inj_target));

  // Watchdog serviced early, late and in its window
  c_wdg_early :
  cover property (@(posedge clk) disable iff (rst) wdg_early);
  c_wdg_late :
  cover property (@(posedge clk) disable iff (rst) wdg_late);
  c_wdg_inside :
  cover property (@(posedge clk) disable iff (rst)
      wdg_enable && wdg_service && wdg_count_q >= wdg_open);

  // Keep the run state at the start of each recovery
  logic [1:0] recovery_from_q;

  always_ff @(posedge clk) begin
    if (rst) recovery_from_q <= STATE_STOPPED;
    else if (recovery_start) recovery_from_q <= run_state;
  end

  // Recovery started from each run state and ended
  c_recovery_stopped :
  cover property (@(posedge clk) disable iff (rst)
      recovering && repair_done && recovery_from_q == STATE_STOPPED);
  c_recovery_running :
  cover property (@(posedge clk) disable iff (rst)
      recovering && repair_done && recovery_from_q == STATE_RUNNING);
  c_recovery_stopping :
  cover property (@(posedge clk) disable iff (rst)
      recovering && repair_done && recovery_from_q == STATE_STOPPING);

  // Requests that meet in one cycle
  c_fault_clear_meets_fault :
  cover property (@(posedge clk) disable iff (rst) |(fault_clear & detect));
  c_irq_clear_meets_set :
  cover property (@(posedge clk) disable iff (rst) |(irq_clear & irq_set));
  c_two_faults :
  cover property (@(posedge clk) disable iff (rst) $countones(detect) > 1);
  c_correction_at_grant :
  cover property (@(posedge clk) disable iff (rst) pipe_corrected && grant);
  c_correction_at_frame_end :
  cover property (@(posedge clk) disable iff (rst) pipe_corrected && end_frame);

  // Noise filter start and reference
  a_start_after_grant :
  assert property (@(posedge clk) disable iff (rst) grant |=> tnr_start)
  else $error("no reference decision in the cycle after a grant");

  a_start_only_after_grant :
  assert property (@(posedge clk) disable iff (rst) tnr_start |-> $past(grant))
  else $error("reference decision without a grant");

  a_use_ref_enabled :
  assert property (@(posedge clk) disable iff (rst)
      tnr_use_ref |-> tnr_start && tnr_enable && dma_cfg.alternate)
  else $error("reference used without the enable and alternation");

  // The reference key leaves out the low bits of bases and strides
  a_bases_aligned :
  assert property (@(posedge clk) disable iff (rst)
      tnr_start |-> dma_cfg.y_base[3:0] == '0 && dma_cfg.uv_base[3:0] == '0 &&
      dma_cfg.y_base2[3:0] == '0 && dma_cfg.uv_base2[3:0] == '0 &&
      dma_cfg.y_stride[3:0] == '0 && dma_cfg.uv_stride[3:0] == '0)
  else $error("base or stride not a multiple of 16 bytes at a frame start");

  a_ref_done_in_frame :
  assert property (@(posedge clk) disable iff (rst) ref_done |-> frame_active)
  else $error("reference outcome outside a frame");

  // Follow the kind of each grant: live, first or second test frame
  logic seq_armed_q;
  logic seq_second_q;
  logic kind_live_q;
  logic kind_first_q;
  logic kind_second_q;
  logic kind_pair_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      seq_armed_q  <= 1'b0;
      seq_second_q <= 1'b0;
    end else if (test_start) begin
      seq_armed_q  <= 1'b1;
      seq_second_q <= 1'b0;
    end else if (restart) begin
      seq_armed_q  <= 1'b0;
      seq_second_q <= 1'b0;
    end else if (grant) begin
      seq_armed_q  <= seq_armed_q && !seq_second_q && test_pair;
      seq_second_q <= seq_armed_q && !seq_second_q && test_pair;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      kind_live_q   <= !seq_armed_q;
      kind_first_q  <= seq_armed_q && !seq_second_q;
      kind_second_q <= seq_armed_q && seq_second_q;
      kind_pair_q   <= seq_armed_q && !seq_second_q && test_pair;
    end
  end

  // Reasons for a frame to have no reference, from the interface rule
  typedef enum int unsigned {
    NO_ENABLE,
    NO_ALTERNATE,
    FIRST_TEST,
    AFTER_TEST,
    PREVIOUS_SET,
    KEY_CHANGED,
    RESTARTED,
    PREVIOUS_ABORTED,
    WRITE_ERROR,
    OVERDUE,
    REFERENCE_FAILED,
    REASONS
  } reason_e;

  logic prev_live_q;
  logic prev_pair_q;
  logic prev_alternate_q;
  logic prev_enable_q;
  logic [WIDTH_W+HEIGHT_W-1:0] prev_size_q;
  format_e prev_format_q;
  logic [1:0][15:0] prev_strides_q;
  logic [3:0][AXI_ADDR_W-1:0] prev_bases_q;
  logic [1:0][15:0] strides;
  logic [3:0][AXI_ADDR_W-1:0] bases;
  logic restarted_q;
  logic aborted_q;
  logic write_error_q;
  logic overdue_q;
  logic failed_q;
  logic [REASONS-1:0] reasons;
  logic restart_event;
  logic write_error_event;
  logic overdue_event;
  logic fail_event;
  logic first_after_start_q;

  assign restart_event = host_start || host_stop || recovery_start;
  assign write_error_event = bus_error && error_tag == tag;
  assign overdue_event = detect[FLT_BUS_TIMEOUT];
  assign fail_event = frame_active && ref_done && ref_fail;

  logic unused_fields;
  assign unused_fields = ^{geom.bayer, dma_cfg.stats_base, dma_cfg.meta_base, dma_cfg.stats_enable,
      dma_cfg.resp_limit, dma_cfg.expect_crc_y, dma_cfg.expect_crc_uv, dma_cfg.expect_crc_stats,
      dma_cfg.expect2_crc_y, dma_cfg.expect2_crc_uv, dma_cfg.expect2_crc_stats,
      dma_cfg.exposures};

  assign strides = {dma_cfg.y_stride, dma_cfg.uv_stride};
  assign bases = {dma_cfg.y_base, dma_cfg.uv_base, dma_cfg.y_base2, dma_cfg.uv_base2};

  always_comb begin
    reasons = '0;
    reasons[NO_ENABLE] = !tnr_enable;
    reasons[NO_ALTERNATE] = !dma_cfg.alternate;
    reasons[FIRST_TEST] = kind_first_q;
    reasons[AFTER_TEST] = (kind_live_q && !prev_live_q) || (kind_second_q && !prev_pair_q);
    reasons[PREVIOUS_SET] = !prev_alternate_q;
    reasons[KEY_CHANGED] = {geom.width, geom.height} != prev_size_q ||
        dma_cfg.format != prev_format_q || strides != prev_strides_q || bases != prev_bases_q;
    reasons[RESTARTED] = restarted_q;
    reasons[PREVIOUS_ABORTED] = aborted_q;
    reasons[WRITE_ERROR] = write_error_q;
    reasons[OVERDUE] = overdue_q;
    reasons[REFERENCE_FAILED] = failed_q;
  end

  // Track each reason from the start of frame n-1 up to the grant of frame n
  always_ff @(posedge clk) begin
    if (rst) begin
      prev_live_q <= 1'b0;
      prev_pair_q <= 1'b0;
      prev_alternate_q <= 1'b0;
      prev_enable_q <= 1'b0;
      restarted_q <= 1'b1;
      aborted_q <= 1'b0;
      write_error_q <= 1'b0;
      overdue_q <= 1'b0;
      failed_q <= 1'b0;
    end else if (tnr_start) begin
      prev_live_q <= kind_live_q;
      prev_pair_q <= kind_pair_q;
      prev_alternate_q <= dma_cfg.alternate;
      prev_enable_q <= tnr_enable;
      prev_size_q <= {geom.width, geom.height};
      prev_format_q <= dma_cfg.format;
      prev_strides_q <= strides;
      prev_bases_q <= bases;
      restarted_q <= restart_event;
      aborted_q <= frame_aborted;
      write_error_q <= write_error_event;
      overdue_q <= overdue_event;
      failed_q <= fail_event;
    end else begin
      restarted_q <= restarted_q || restart_event;
      aborted_q <= aborted_q || frame_aborted;
      write_error_q <= write_error_q || write_error_event;
      overdue_q <= overdue_q || overdue_event;
      failed_q <= failed_q || fail_event;
    end
  end

  a_ref_rule :
  assert property (@(posedge clk) disable iff (rst) tnr_start |-> tnr_use_ref == (reasons == '0))
  else $error("reference decision against the rule, reasons %b", $sampled(reasons));

  // Never a reference for a first test frame or right after a start or recovery
  always_ff @(posedge clk) begin
    if (rst) first_after_start_q <= 1'b1;
    else if (tnr_start) first_after_start_q <= host_start || recovery_start;
    else if (host_start || recovery_start) first_after_start_q <= 1'b1;
  end

  a_no_ref_first :
  assert property (@(posedge clk) disable iff (rst)
      tnr_start && (kind_first_q || first_after_start_q) |-> !tnr_use_ref)
  else $error("reference used by a first test frame or the first frame after a start");

  // Each reference outcome: used, or none for one reason alone
  c_ref_used :
  cover property (@(posedge clk) disable iff (rst) tnr_start && tnr_use_ref);

  for (genvar reason = 0; reason < REASONS; reason++) begin : g_reason
    c_no_ref_alone :
    cover property (@(posedge clk) disable iff (rst) tnr_start && reasons == REASONS'(1 << reason));
  end

  // Enable and alternation switched on together at an even and an odd frame
  c_switch_on_even :
  cover property (@(posedge clk) disable iff (rst)
      tnr_start && reasons == REASONS'(1 << PREVIOUS_SET) && !prev_enable_q && !desc_frame[0]);
  c_switch_on_odd :
  cover property (@(posedge clk) disable iff (rst)
      tnr_start && reasons == REASONS'(1 << PREVIOUS_SET) && !prev_enable_q && desc_frame[0]);

  // Aborts by the reference and a failed reference
  c_read_error_abort :
  cover property (@(posedge clk) disable iff (rst) reference_abort && read_error && frame_aborted);
  c_reference_write_abort :
  cover property (@(posedge clk) disable iff (rst) reference_abort && !read_error && frame_aborted);
  c_ref_failed :
  cover property (@(posedge clk) disable iff (rst) fail_event);

endmodule
