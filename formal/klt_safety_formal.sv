// Recovery bound proof harness

module klt_safety_formal
  import klt_pkg::*;
#(
    parameter int unsigned REPAIR_MAX = 8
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

  logic rst;
  logic started = 1'b0;
  logic flush, fault_p, fault_n, irq;
  logic repair_wait_q;
  logic [7:0] repair_age_q;
  logic [7:0] recovering_age_q;

  klt_seq_if seq ();
  klt_desc_if desc ();
  klt_ctl_if ctl ();

  assign rst = !started;
  always_ff @(posedge clk) started <= 1'b1;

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
  assign ctl.fault_clear = '0;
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
      .unit_fault    ({(7 * FAULT_W)'(0), unit_fault}),
      .unit_corrected('0),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
  );

  // The register block answers a repair within REPAIR_MAX cycles
  always_ff @(posedge clk) begin
    if (rst) begin
      repair_wait_q <= 1'b0;
      repair_age_q  <= '0;
    end else if (ctl.repair) begin
      repair_wait_q <= 1'b1;
      repair_age_q  <= '0;
    end else if (repair_done) begin
      repair_wait_q <= 1'b0;
    end else if (repair_wait_q) begin
      repair_age_q <= repair_age_q + 1'b1;
    end
  end

  always_comb begin
    if (repair_done) assume (repair_wait_q && !ctl.repair);
    if (repair_wait_q && repair_age_q >= 8'(REPAIR_MAX - 1)) assume (repair_done);
  end

  // Count cycles in recovery
  always_ff @(posedge clk) begin
    if (rst || !ctl.recovering) recovering_age_q <= '0;
    else recovering_age_q <= recovering_age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (recovering_age_q <= 8'(REPAIR_MAX + 1));
      assert (!ctl.recovering || repair_wait_q || repair_done);
      assert (repair_age_q < 8'(REPAIR_MAX));
    end
  end

endmodule
