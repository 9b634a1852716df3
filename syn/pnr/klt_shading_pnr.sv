// Shading with flat stream and table ports

module klt_shading_pnr
  import klt_pkg::*;
#(
    localparam int unsigned TABLE_ADDR_W = 9,
    localparam int unsigned TABLE_DATA_W = 2 * SHD_GAIN_W
) (
    input  logic                                                  clk,
    input  logic                                                  rst,
    input  geom_cfg_t                                             geom,
    input  shading_cfg_t                                          cfg,
           klt_frame_if.unit                                      frame,
    input  logic                                                  tbl_valid,
    output logic                                                  tbl_ready,
    input  logic                                                  tbl_we,
    input  logic             [TABLE_ADDR_W-1:0]                   tbl_addr,
    input  logic             [   SHD_BANKS-1:0][TABLE_DATA_W-1:0] tbl_wdata,
    input  logic                                                  tbl_table_ready,
    output logic                                                  tbl_rvalid,
    output logic             [   SHD_BANKS-1:0][TABLE_DATA_W-1:0] tbl_rdata,
    output logic             [   SHD_BANKS-1:0]                   tbl_rerror,
    input  logic                                                  in_valid,
    output logic                                                  in_ready,
    input  logic                                                  in_sof,
    input  logic                                                  in_eol,
    input  logic             [             1:0][       LIN_W-1:0] in_data,
    output logic                                                  out_valid,
    input  logic                                                  out_ready,
    output logic                                                  out_sof,
    output logic                                                  out_eol,
    output logic             [             1:0][       LIN_W-1:0] out_data,
           klt_fault_if.src                                       fault,
    input  inj_req_t                                              inj,
    output logic                                                  inj_done
);

  klt_tbl_if #(
      .LANES (SHD_BANKS),
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_DATA_W)
  ) tbl ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();

  assign tbl.valid = tbl_valid;
  assign tbl.we = tbl_we;
  assign tbl.addr = tbl_addr;
  assign tbl.wdata = tbl_wdata;
  assign tbl.table_ready = tbl_table_ready;
  assign tbl_ready = tbl.ready;
  assign tbl_rvalid = tbl.rvalid;
  assign tbl_rdata = tbl.rdata;
  assign tbl_rerror = tbl.rerror;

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

  klt_shading u_shading (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .tbl     (tbl),
      .in      (in),
      .out     (out),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

endmodule
