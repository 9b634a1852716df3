// Exposure line counter proof harness

module klt_hdr_lines_formal
  import klt_pkg::*;
#(
    parameter bit UPSET = 1'b0
) (
    input logic                       clk,
    // Merge unit input
    input logic                       in_valid,
    input logic                       in_sof,
    input logic                       in_eol,
    input logic        [   EXP_W-1:0] in_exposure,
    input logic                       out_ready,
    input logic                       hdr_flush,
    input logic        [         1:0] exposures,
    input logic        [HEIGHT_W-1:0] height,
    // Safety manager
    input logic        [         7:0] unit_idle,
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
    input logic                       test_request,
    input logic                       hold,
    input logic                       repair_done,
    input logic                       wdg_service,
    input safety_cfg_t                safety_cfg,
    input logic                       inj_arm,
    input logic        [         1:0] inj_kind,
    input logic        [         7:0] inj_target,
    input logic        [         7:0] inj_bit
);

  localparam int unsigned INJ_COUNTER = 2;
  localparam logic [7:0] COPY_A = klt_regs_pkg::INJ_EXP_COUNTER_A;
  localparam logic [7:0] COPY_END = klt_regs_pkg::INJ_EXP_COUNTER_END;

  logic rst;
  logic repair;
  logic recovering;
  logic [FAULT_W-1:0] fault_status;
  logic [23:0] watchdog_count;
  geom_cfg_t geom;
  hdr_cfg_t cfg;
  logic inj_done;

  klt_frame_if frame ();
  klt_exp_if in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();
  klt_lines_if lines ();
  klt_fault_if fault ();

  // Merge unit with a free input stream
  assign geom = '{width: WIDTH_W'(64), height: height, bayer: BAYER_RGGB};

  always_comb begin
    cfg = '0;
    cfg.exposures = exposures;
  end

  assign frame.flush = hdr_flush;
  assign in.valid = in_valid;
  assign in.sof = in_sof;
  assign in.eol = in_eol;
  assign in.exposure = in_exposure;
  assign in.data = '0;
  assign out.ready = out_ready;

  klt_hdr u_hdr (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .in      (in),
      .out     (out),
      .lines   (lines),
      .fault   (fault),
      .inj     ('0),
      .inj_done(inj_done)
  );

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
      .test_running  (1'b0),
      .test_dropped  ('0),
      .exposure_lines(lines.lines),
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

  // A SOF never ends a line at 64-pixel lines
  always_comb begin
    if (in_valid) assume (!(in_sof && in_eol));
  end

  // Classify the counter upsets
  logic copy_inject;
  logic copy_flip;

  assign copy_inject = inj_arm && inj_kind == 2'(INJ_COUNTER) && inj_target >= COPY_A &&
      inj_target < COPY_END;
  assign copy_flip = copy_inject && inj_bit[3:0] < 4'(HEIGHT_W) &&
      !u_hookup.u_safety.recovering_q && !u_hookup.u_safety.recovery_start;

  always_comb begin
    if (!UPSET) assume (!copy_inject);
  end

  // Merge unit counters of the previous cycle
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines_q;
  logic flip_q;
  logic flip_qq;

  always_ff @(posedge clk) begin
    lines_q <= rst ? '0 : lines.lines;
    flip_q  <= !rst && copy_flip;
    flip_qq <= !rst && flip_q;
  end

  // Counters step by one, clear or hold
  always_comb begin
    if (!rst) begin
      for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
        assert (lines.lines[exposure] == lines_q[exposure] ||
                lines.lines[exposure] == lines_q[exposure] + 1'b1 || lines.lines[exposure] == '0);
      end
    end
  end

  // Without upsets both copies follow the merge unit
  always_comb begin
    if (!rst && !UPSET) begin
      assert (u_hookup.u_safety.exposure_prev_q == lines_q);
      assert (u_hookup.u_safety.exposure_a_q == lines_q);
      assert (u_hookup.u_safety.exposure_b_q == lines_q);
      assert (!u_hookup.u_safety.exposure_mismatch);
    end
  end

  // An upset of one copy is a COUNTER fault in the next cycle
  always_comb begin
    if (!rst && UPSET && flip_q) begin
      assert (u_hookup.u_safety.own_faults[FLT_COUNTER] || u_hookup.u_safety.recovery_start);
    end
    if (!rst && UPSET && flip_qq) begin
      assert (u_hookup.u_safety.recovery_start || u_hookup.u_safety.recovering_q);
    end
  end

endmodule
