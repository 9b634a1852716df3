// Safety manager proof environment

module klt_safety_hookup
  import klt_pkg::*;
#(
    parameter int unsigned PIPE_UNITS  = 8,
    parameter int unsigned FAULT_UNITS = 10
) (
    input  logic                                          clk,
    output logic                                          rst,
    // Pixel units, one of them reporting faults
    input  logic        [   PIPE_UNITS-1:0]               unit_idle,
    input  logic        [      FAULT_W-1:0]               unit_fault,
    // Ingress
    input  logic                                          sof_waiting,
    input  logic                                          frame_end,
    input  logic                                          frame_abort,
    input  logic        [             31:0]               frame_count,
    input  logic        [     HEIGHT_W-1:0]               line_count,
    input  logic                                          test_running,
    input  logic        [             31:0]               test_dropped,
    // Merge unit
    input  logic        [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] exposure_lines,
    // DMA
    input  logic                                          desc_ready,
    input  logic                                          status_ready,
    input  logic                                          done,
    input  logic        [        TAG_W-1:0]               done_tag,
    input  logic                                          done_aborted,
    input  logic                                          bus_error,
    input  logic        [        TAG_W-1:0]               error_tag,
    // Register block
    input  logic                                          start,
    input  logic                                          stop,
    input  logic                                          test_request,
    input  logic                                          hold,
    input  logic                                          repair_done,
    input  logic                                          wdg_service,
    input  logic        [      FAULT_W-1:0]               fault_clear,
    input  safety_cfg_t                                   safety_cfg,
    input  logic                                          inj_arm,
    input  logic        [              1:0]               inj_kind,
    input  logic        [              7:0]               inj_target,
    input  logic        [              7:0]               inj_bit,
    // Seen by the proofs
    output logic                                          repair,
    output logic                                          recovering,
    output logic        [      FAULT_W-1:0]               fault_status,
    output logic        [             23:0]               watchdog_count
);

  logic started = 1'b0;
  logic flush, frame_done, fault_p, fault_n, irq;

  klt_seq_if seq ();
  klt_desc_if desc ();
  klt_ctl_if ctl ();
  klt_lines_if lines ();
  klt_tone_if tone ();
  klt_tnr_if tnr ();

  // Leave the pair flag, the grid in use, the reference inputs, the line ends
  // at the sensor input and the committed fields of the reference key free in
  // every cycle
  (* anyseq *) logic test_pair;
  (* anyseq *) logic input_line_end;
  (* anyseq *) logic grid_valid;
  (* anyseq *) logic [TONE_GRID_FRAME_W-1:0] grid_frame;
  (* anyseq *) logic ref_done;
  (* anyseq *) logic ref_fail;
  (* anyseq *) logic read_error;
  (* anyseq *) geom_cfg_t geom;
  (* anyseq *) dma_cfg_t dma_cfg;
  (* anyseq *) logic tnr_enable;

  // Reset in the first cycle only
  assign rst = !started;
  always_ff @(posedge clk) started <= 1'b1;

  // Drive the ingress side
  assign seq.sof_waiting = sof_waiting;
  assign seq.frame_start = 1'b0;
  assign seq.frame_end = frame_end;
  assign seq.frame_abort = frame_abort;
  assign seq.frame_count = frame_count;
  assign seq.line_count = line_count;
  assign seq.test_running = test_running;
  assign seq.test_dropped = test_dropped;

  // Drive the merge unit and tone unit sides
  assign lines.lines = exposure_lines;
  assign tone.grid_valid = grid_valid;
  assign tone.grid_frame = grid_frame;
  assign tnr.ref_done = ref_done;
  assign tnr.ref_fail = ref_fail;
  assign tnr.read_error = read_error;

  // Drive the DMA side
  assign desc.desc_ready = desc_ready;
  assign desc.status_ready = status_ready;
  assign desc.done = done;
  assign desc.done_tag = done_tag;
  assign desc.done_aborted = done_aborted;
  assign desc.bus_error = bus_error;
  assign desc.error_tag = error_tag;
  assign desc.idle = 1'b1;

  // Drive the register block side
  assign ctl.start = start;
  assign ctl.stop = stop;
  assign ctl.hold = hold;
  assign ctl.init_busy = 1'b0;
  assign ctl.commit_done = 1'b0;
  assign ctl.commit_failed = 1'b0;
  assign ctl.repair_done = repair_done;
  assign ctl.wdg_service = wdg_service;
  assign ctl.test_request = test_request;
  assign ctl.irq_clear = '0;
  assign ctl.fault_clear = fault_clear;
  assign ctl.irq_enable = '0;
  assign ctl.safety_cfg = safety_cfg;
  assign ctl.inj_arm = inj_arm;
  assign ctl.inj_kind = inj_kind;
  assign ctl.inj_target = inj_target;
  assign ctl.inj_bit = inj_bit;

  klt_safety #(
      .PIPE_UNITS (PIPE_UNITS),
      .FAULT_UNITS(FAULT_UNITS)
  ) u_safety (
      .clk           (clk),
      .rst           (rst),
      .test_pair     (test_pair),
      .geom          (geom),
      .dma_cfg       (dma_cfg),
      .tnr_enable    (tnr_enable),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .lines         (lines),
      .tone          (tone),
      .tnr           (tnr),
      .flush         (flush),
      .unit_idle     (unit_idle),
      .unit_fault    ({((FAULT_UNITS - 1) * FAULT_W)'(0), unit_fault}),
      .unit_corrected('0),
      .input_line_end(input_line_end),
      .frame_done    (frame_done),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
  );

  assign repair = ctl.repair;
  assign recovering = ctl.recovering;
  assign fault_status = ctl.fault_status;
  assign watchdog_count = u_safety.watchdog_q;

endmodule
