// Ingress with a flat stream port

module klt_ingress_pnr
  import klt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
    input  geom_cfg_t                                geom,
    input  ingress_cfg_t                             cfg,
    input  logic                                     s_axis_tvalid,
    output logic                                     s_axis_tready,
    input  logic              [     31:0]            s_axis_tdata,
    input  logic              [      3:0]            s_axis_tkeep,
    input  logic              [      0:0]            s_axis_tuser,
    input  logic                                     s_axis_tlast,
    input  logic              [      1:0]            s_axis_tdest,
           klt_seq_if.ingress                        seq,
           klt_frame_if.unit                         frame,
    output logic                                     out_valid,
    input  logic                                     out_ready,
    output logic                                     out_sof,
    output logic                                     out_eol,
    output logic              [EXP_W-1:0]            out_exposure,
    output logic              [      1:0][RAW_W-1:0] out_data,
           klt_fault_if.src                          fault,
    input  inj_req_t                                 inj,
    output logic                                     inj_done
);

  klt_exp_if out ();

  assign out_valid = out.valid;
  assign out_sof = out.sof;
  assign out_eol = out.eol;
  assign out_exposure = out.exposure;
  assign out_data = out.data;
  assign out.ready = out_ready;

  klt_ingress u_ingress (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .cfg          (cfg),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .seq          (seq),
      .frame        (frame),
      .out          (out),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

endmodule
