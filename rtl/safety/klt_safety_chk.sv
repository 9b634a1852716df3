// Safety manager checks

module klt_safety_chk
  import klt_pkg::*;
#(
    parameter int unsigned RECOVERY_BOUND  = 1330,
    parameter int unsigned COUNTER_TARGETS = 10
) (
    input logic               clk,
    input logic               rst,
    input logic               fault_p,
    input logic               fault_n,
    input logic [FAULT_W-1:0] detect,
    input logic [FAULT_W-1:0] pair_mask,
    input logic               grant,
    input logic               frame_active,
    input logic               hold,
    input logic               recovering,
    input logic               desc_valid,
    input logic               desc_ready,
    input logic [  TAG_W-1:0] desc_tag,
    input logic               status_valid,
    input logic               status_ready,
    input logic [  TAG_W-1:0] status_tag,
    input logic               wdg_enable,
    input logic               wdg_service,
    input logic [       23:0] wdg_open,
    input logic [       23:0] wdg_close,
    input logic               wdg_fault,
    input logic               test_start,
    input logic               test_end,
    input logic               test_pair,
    input logic               desc_test,
    input logic               desc_test_second,
    input logic [       31:0] desc_frame,
    input logic               tone_grant,
    input logic [       31:0] tone_frame_count,
    input logic               end_frame,
    input logic               status_push,
    input logic [        1:0] run_state,
    input logic               recovery_start,
    input logic               repair_done,
    input logic [FAULT_W-1:0] fault_clear,
    input logic [        4:0] irq_set,
    input logic [        4:0] irq_clear,
    input logic               pipe_corrected,
    input logic               counter_inject,
    input logic [        7:0] inj_target,
    input logic               forced_timeout,
    input logic               exposure_progress,
    input logic               counter_mismatch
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

  // The tone unit sees every grant with the count the frame gets
  a_tone_grant :
  assert property (@(posedge clk) disable iff (rst)
      tone_grant == grant and (grant |=> desc_frame == $past(
      tone_frame_count
  )))
  else $error("tone unit grant or frame count differs from the descriptor");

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

  localparam int unsigned FAULT_BITS = FLT_TEST_FRAME + 1;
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

  // An upset of a line or exposure counter copy is seen in the next cycle
  a_upset_caught :
  assert property (@(posedge clk) disable iff (rst)
      counter_inject && inj_target >= 8'd2 && !recovering && !recovery_start |=>
      counter_mismatch || recovery_start)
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

endmodule
