// Recovery bound proof harness

module klt_safety_formal
  import klt_pkg::*;
#(
    parameter int unsigned REPAIR_MAX = 8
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

  logic rst;
  logic repair, recovering;
  logic [FAULT_W-1:0] fault_status;
  logic [23:0] watchdog_count;
  logic repair_wait_q;
  logic [7:0] repair_age_q;
  logic [7:0] recovering_age_q;

  klt_safety_hookup u_hookup (
      .clk           (clk),
      .rst           (rst),
      .unit_idle     (unit_idle),
      .unit_fault    (unit_fault),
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
      .fault_clear   ('0),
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

  // The register block answers a repair within REPAIR_MAX cycles
  always_ff @(posedge clk) begin
    if (rst) begin
      repair_wait_q <= 1'b0;
      repair_age_q  <= '0;
    end else if (repair) begin
      repair_wait_q <= 1'b1;
      repair_age_q  <= '0;
    end else if (repair_done) begin
      repair_wait_q <= 1'b0;
    end else if (repair_wait_q) begin
      repair_age_q <= repair_age_q + 1'b1;
    end
  end

  always_comb begin
    if (repair_done) assume (repair_wait_q && !repair);
    if (repair_wait_q && repair_age_q >= 8'(REPAIR_MAX - 1)) assume (repair_done);
  end

  // Count cycles in recovery
  always_ff @(posedge clk) begin
    if (rst || !recovering) recovering_age_q <= '0;
    else recovering_age_q <= recovering_age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (recovering_age_q <= 8'(REPAIR_MAX + 1));
      assert (!recovering || repair_wait_q || repair_done);
      assert (repair_age_q < 8'(REPAIR_MAX));
    end
  end

endmodule
