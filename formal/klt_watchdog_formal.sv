// Watchdog window proof harness

module klt_watchdog_formal
  import klt_pkg::*;
#(
    parameter int unsigned LIMIT = 15
) (
    input logic                                          clk,
    input logic        [              7:0]               unit_idle,
    input logic        [      FAULT_W-1:0]               unit_fault,
    input logic                                          sof_waiting,
    input logic                                          frame_end,
    input logic                                          frame_abort,
    input logic        [             31:0]               frame_count,
    input logic        [     HEIGHT_W-1:0]               line_count,
    input logic                                          test_running,
    input logic        [             31:0]               test_dropped,
    input logic        [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] exposure_lines,
    input logic                                          desc_ready,
    input logic                                          status_ready,
    input logic                                          done,
    input logic        [        TAG_W-1:0]               done_tag,
    input logic                                          done_aborted,
    input logic                                          bus_error,
    input logic        [        TAG_W-1:0]               error_tag,
    input logic                                          start,
    input logic                                          stop,
    input logic                                          test_request,
    input logic                                          hold,
    input logic                                          repair_done,
    input logic                                          wdg_service,
    input safety_cfg_t                                   safety_cfg,
    input logic                                          inj_arm,
    input logic        [              1:0]               inj_kind,
    input logic        [              7:0]               inj_target,
    input logic        [              7:0]               inj_bit
);

  localparam logic [23:0] LAST = 24'(LIMIT);

  logic rst;
  logic repair, recovering;
  logic [FAULT_W-1:0] fault_status;
  logic [23:0] watchdog_count;
  logic [FAULT_W-1:0] other_faults;

  // Leave every other input free, but let no unit report the watchdog bit
  assign other_faults = unit_fault & ~(FAULT_W'(1) << FLT_WATCHDOG);

  // Clear the fault status in every cycle, so it shows each cycle's detection
  klt_safety_hookup u_hookup (
      .clk           (clk),
      .rst           (rst),
      .unit_idle     (unit_idle),
      .unit_fault    (other_faults),
      .sof_waiting   (sof_waiting),
      .frame_end     (frame_end),
      .frame_abort   (frame_abort),
      .frame_count   (frame_count),
      .line_count    (line_count),
      .test_running  (test_running),
      .test_dropped  (test_dropped),
      .exposure_lines(exposure_lines),
      .desc_ready    (desc_ready),
      .status_ready  (status_ready),
      .done          (done),
      .done_tag      (done_tag),
      .done_aborted  (done_aborted),
      .bus_error     (bus_error),
      .error_tag     (error_tag),
      .start         (start),
      .stop          (stop),
      .test_request  (test_request),
      .hold          (hold),
      .repair_done   (repair_done),
      .wdg_service   (wdg_service),
      .fault_clear   ('1),
      .safety_cfg    (safety_cfg),
      .inj_arm       (inj_arm),
      .inj_kind      (inj_kind),
      .inj_target    (inj_target),
      .inj_bit       (inj_bit),
      .repair        (repair),
      .recovering    (recovering),
      .fault_status  (fault_status),
      .watchdog_count(watchdog_count)
  );

  // Keep the window small and fixed while enabled
  safety_cfg_t cfg_q;

  always_ff @(posedge clk) cfg_q <= safety_cfg;

  always_comb begin
    assume (safety_cfg.wdg_open <= LAST && safety_cfg.wdg_close <= LAST);
    if (!rst && safety_cfg.wdg_enable && cfg_q.wdg_enable) begin
      assume (safety_cfg.wdg_open == cfg_q.wdg_open && safety_cfg.wdg_close == cfg_q.wdg_close);
    end
  end

  // Count cycles since the last service, enable or fault
  logic [23:0] since_q;
  logic early;
  logic late;
  logic expected;
  logic [1:0] expected_q;

  assign early = wdg_service && since_q < safety_cfg.wdg_open;
  assign late = !wdg_service && since_q >= safety_cfg.wdg_close;
  assign expected = safety_cfg.wdg_enable && (early || late);

  always_ff @(posedge clk) begin
    if (rst || !safety_cfg.wdg_enable || wdg_service || expected) since_q <= '0;
    else if (since_q != '1) since_q <= since_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) expected_q <= '0;
    else expected_q <= {expected_q[0], expected};
  end

  // The fault status shows each cycle's detection two cycles later
  logic [1:0] age_q;

  always_ff @(posedge clk) begin
    if (rst) age_q <= '0;
    else if (age_q != 2'd2) age_q <= age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (since_q == watchdog_count);
      if (age_q == 2'd2) assert (fault_status[FLT_WATCHDOG] == expected_q[1]);
    end
  end

endmodule
