// Watchdog window proof harness

module klt_watchdog_formal
  import klt_pkg::*;
#(
    parameter int unsigned LIMIT = 15
) (
    input logic                       clk,
    input logic        [         6:0] unit_idle,
    input logic        [ FAULT_W-1:0] unit_fault,
    input logic                       sof_waiting,
    input logic                       frame_end,
    input logic                       frame_abort,
    input logic        [        31:0] frame_count,
    input logic        [HEIGHT_W-1:0] line_count,
    input logic                       desc_ready,
    input logic                       status_ready,
    input logic                       done,
    input logic        [   TAG_W-1:0] done_tag,
    input logic                       done_aborted,
    input logic                       bus_error,
    input logic        [   TAG_W-1:0] error_tag,
    input logic                       start,
    input logic                       stop,
    input logic                       hold,
    input logic                       repair_done,
    input logic                       wdg_service,
    input safety_cfg_t                safety_cfg,
    input logic                       inj_arm,
    input logic        [         1:0] inj_kind,
    input logic        [         7:0] inj_target,
    input logic        [         7:0] inj_bit
);

  localparam logic [23:0] LAST = 24'(LIMIT);

  logic rst;
  logic started = 1'b0;
  logic flush, fault_p, fault_n, irq;
  logic [FAULT_W-1:0] other_faults;

  klt_seq_if seq ();
  klt_desc_if desc ();
  klt_ctl_if ctl ();

  assign rst = !started;
  always_ff @(posedge clk) started <= 1'b1;

  // Leave every other input free, but let no unit report the watchdog bit
  assign other_faults = unit_fault & ~(FAULT_W'(1) << FLT_WATCHDOG);

  assign seq.sof_waiting = sof_waiting;
  assign seq.frame_start = 1'b0;
  assign seq.frame_end = frame_end;
  assign seq.frame_abort = frame_abort;
  assign seq.frame_count = frame_count;
  assign seq.line_count = line_count;
  assign desc.desc_ready = desc_ready;
  assign desc.status_ready = status_ready;
  assign desc.done = done;
  assign desc.done_tag = done_tag;
  assign desc.done_aborted = done_aborted;
  assign desc.bus_error = bus_error;
  assign desc.error_tag = error_tag;
  assign desc.idle = 1'b1;
  assign ctl.start = start;
  assign ctl.stop = stop;
  assign ctl.hold = hold;
  assign ctl.init_busy = 1'b0;
  assign ctl.commit_done = 1'b0;
  assign ctl.commit_failed = 1'b0;
  assign ctl.repair_done = repair_done;
  assign ctl.wdg_service = wdg_service;
  assign ctl.irq_clear = '0;
  assign ctl.fault_clear = '1;
  assign ctl.irq_enable = '0;
  assign ctl.safety_cfg = safety_cfg;
  assign ctl.inj_arm = inj_arm;
  assign ctl.inj_kind = inj_kind;
  assign ctl.inj_target = inj_target;
  assign ctl.inj_bit = inj_bit;

  klt_safety u_safety (
      .clk           (clk),
      .rst           (rst),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .flush         (flush),
      .unit_idle     (unit_idle),
      .unit_fault    ({(7 * FAULT_W)'(0), other_faults}),
      .unit_corrected('0),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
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
      assert (since_q == u_safety.watchdog_q);
      if (age_q == 2'd2) assert (ctl.fault_status[FLT_WATCHDOG] == expected_q[1]);
    end
  end

endmodule
