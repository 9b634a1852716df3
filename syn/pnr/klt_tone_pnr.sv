// Tone unit with flat stream and grant ports

module klt_tone_pnr
  import klt_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst,
    input  geom_cfg_t                                           geom,
    input  tone_cfg_t                                           cfg,
           klt_frame_if.unit                                    frame,
    input  logic                                                seq_grant,
    input  logic             [                 31:0]            seq_frame_count,
    input  logic                                                seq_start,
    input  logic                                                seq_in_flight,
    input  logic                                                seq_test_start,
    input  logic                                                seq_test_end,
    output logic                                                seq_grid_valid,
    output logic             [TONE_GRID_FRAME_W-1:0]            seq_grid_frame,
    input  logic                                                in_valid,
    output logic                                                in_ready,
    input  logic                                                in_sof,
    input  logic                                                in_eol,
    input  logic             [                  1:0][LIN_W-1:0] in_data,
    output logic                                                out_valid,
    input  logic                                                out_ready,
    output logic                                                out_sof,
    output logic                                                out_eol,
    output logic             [                  1:0][PIX_W-1:0] out_data,
           klt_fault_if.src                                     fault,
    input  inj_req_t                                            inj,
    output logic                                                inj_done
);

  klt_tone_if seq ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(PIX_W)) out ();

  assign seq.grant = seq_grant;
  assign seq.frame_count = seq_frame_count;
  assign seq.start = seq_start;
  assign seq.in_flight = seq_in_flight;
  assign seq.test_start = seq_test_start;
  assign seq.test_end = seq_test_end;
  assign seq_grid_valid = seq.grid_valid;
  assign seq_grid_frame = seq.grid_frame;

  assign in.valid = in_valid;
  assign in.sof = in_sof;
  assign in.eol = in_eol;
  assign in.data = in_data;
  assign in_ready = in.ready;

  assign out_valid = out.valid;
  assign out_sof = out.sof;
  assign out_eol = out.eol;
  assign out_data = out.data;
  assign out.ready = out_ready;

  klt_tone u_tone (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .seq     (seq),
      .in      (in),
      .out     (out),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

endmodule
