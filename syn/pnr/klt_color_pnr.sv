// Colour with flat stream and table ports

module klt_color_pnr
  import klt_pkg::*;
#(
    localparam int unsigned TABLE_ADDR_W = 8,
    localparam int unsigned TABLE_DATA_W = 2 * GAMMA_W
) (
    input  logic                                                  clk,
    input  logic                                                  rst,
    input  geom_cfg_t                                             geom,
    input  color_cfg_t                                            cfg,
           klt_frame_if.unit                                      frame,
    input  logic                                                  tbl_valid,
    output logic                                                  tbl_ready,
    input  logic                                                  tbl_we,
    input  logic             [TABLE_ADDR_W-1:0]                   tbl_addr,
    input  logic             [             1:0][TABLE_DATA_W-1:0] tbl_wdata,
    input  logic                                                  tbl_table_ready,
    output logic                                                  tbl_rvalid,
    output logic             [             1:0][TABLE_DATA_W-1:0] tbl_rdata,
    output logic             [             1:0]                   tbl_rerror,
    input  logic                                                  in_valid,
    output logic                                                  in_ready,
    input  logic                                                  in_sof,
    input  logic                                                  in_eol,
    input  logic             [             1:0][     3*PIX_W-1:0] in_data,
    output logic                                                  y_out_valid,
    input  logic                                                  y_out_ready,
    output logic                                                  y_out_sof,
    output logic                                                  y_out_eol,
    output logic             [             1:0][       YUV_W-1:0] y_out_data,
    output logic                                                  uv_out_valid,
    input  logic                                                  uv_out_ready,
    output logic                                                  uv_out_sof,
    output logic                                                  uv_out_eol,
    output logic             [             1:0][       YUV_W-1:0] uv_out_data,
           klt_fault_if.src                                       fault,
    input  inj_req_t                                              inj,
    output logic                                                  inj_done
);

  klt_tbl_if #(
      .LANES (2),
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_DATA_W)
  ) tbl ();
  klt_pix_if #(.LANE_W(3 * PIX_W)) in ();
  klt_pix_if #(.LANE_W(YUV_W)) y_out ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_out ();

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

  assign y_out_valid = y_out.valid;
  assign y_out_sof = y_out.sof;
  assign y_out_eol = y_out.eol;
  assign y_out_data = y_out.data;
  assign y_out.ready = y_out_ready;

  assign uv_out_valid = uv_out.valid;
  assign uv_out_sof = uv_out.sof;
  assign uv_out_eol = uv_out.eol;
  assign uv_out_data = uv_out.data;
  assign uv_out.ready = uv_out_ready;

  klt_color u_color (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .tbl     (tbl),
      .in      (in),
      .y_out   (y_out),
      .uv_out  (uv_out),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

endmodule
