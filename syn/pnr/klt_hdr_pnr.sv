// Merge unit with flat stream ports

module klt_hdr_pnr
  import klt_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst,
    input  geom_cfg_t                                          geom,
    input  hdr_cfg_t                                           cfg,
           klt_frame_if.unit                                   frame,
    input  logic                                               in_valid,
    output logic                                               in_ready,
    input  logic                                               in_sof,
    input  logic                                               in_eol,
    input  logic             [        EXP_W-1:0]               in_exposure,
    input  logic             [              1:0][   RAW_W-1:0] in_data,
    output logic                                               out_valid,
    input  logic                                               out_ready,
    output logic                                               out_sof,
    output logic                                               out_eol,
    output logic             [              1:0][   LIN_W-1:0] out_data,
    output logic             [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines,
           klt_fault_if.src                                    fault,
    input  inj_req_t                                           inj,
    output logic                                               inj_done
);

  klt_exp_if in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();
  klt_lines_if counters ();

  assign in.valid = in_valid;
  assign in.sof = in_sof;
  assign in.eol = in_eol;
  assign in.exposure = in_exposure;
  assign in.data = in_data;
  assign in_ready = in.ready;

  assign out_valid = out.valid;
  assign out_sof = out.sof;
  assign out_eol = out.eol;
  assign out_data = out.data;
  assign out.ready = out_ready;

  assign lines = counters.lines;

  klt_hdr u_hdr (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .in      (in),
      .out     (out),
      .lines   (counters),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

endmodule
