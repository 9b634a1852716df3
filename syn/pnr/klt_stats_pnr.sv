// Statistics with a flat stream port

module klt_stats_pnr
  import klt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst,
    input  geom_cfg_t                            geom,
    input  stats_cfg_t                           cfg,
           klt_frame_if.unit                     frame,
    input  logic                                 in_valid,
    input  logic                                 in_ready,
    input  logic                                 in_sof,
    input  logic                                 in_eol,
    input  logic              [1:0][3*PIX_W-1:0] in_data,
    input  logic                                 frame_done,
           klt_stats_if.stats                    rd,
    input  inj_req_t                             inj,
    output logic                                 inj_done,
           klt_fault_if.src                      fault
);

  klt_pix_if #(.LANE_W(3 * PIX_W)) in ();

  assign in.valid = in_valid;
  assign in.ready = in_ready;
  assign in.sof   = in_sof;
  assign in.eol   = in_eol;
  assign in.data  = in_data;

  klt_stats u_stats (
      .clk       (clk),
      .rst       (rst),
      .geom      (geom),
      .cfg       (cfg),
      .frame     (frame),
      .in        (in),
      .frame_done(frame_done),
      .rd        (rd),
      .inj       (inj),
      .inj_done  (inj_done),
      .fault     (fault)
  );

endmodule
