// Noise filter with flat stream ports

module klt_tnr_pnr
  import klt_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst,
    input  geom_cfg_t                                    geom,
    input  tnr_cfg_t                                     cfg,
    input  format_e                                      format,
    input  logic             [          15:0]            y_stride,
    input  logic             [          15:0]            uv_stride,
    input  logic             [          15:0]            resp_limit,
           klt_frame_if.unit                             frame,
           klt_tnr_if.unit                               link,
    input  logic                                         y_in_valid,
    output logic                                         y_in_ready,
    input  logic                                         y_in_sof,
    input  logic                                         y_in_eol,
    input  logic             [           1:0][YUV_W-1:0] y_in_data,
    input  logic                                         uv_in_valid,
    output logic                                         uv_in_ready,
    input  logic                                         uv_in_sof,
    input  logic                                         uv_in_eol,
    input  logic             [           1:0][YUV_W-1:0] uv_in_data,
    output logic                                         y_out_valid,
    input  logic                                         y_out_ready,
    output logic                                         y_out_sof,
    output logic                                         y_out_eol,
    output logic             [           1:0][YUV_W-1:0] y_out_data,
    output logic                                         uv_out_valid,
    input  logic                                         uv_out_ready,
    output logic                                         uv_out_sof,
    output logic                                         uv_out_eol,
    output logic             [           1:0][YUV_W-1:0] uv_out_data,
    output logic             [  AXI_ID_W-1:0]            m_axi_arid,
    output logic             [AXI_ADDR_W-1:0]            m_axi_araddr,
    output logic             [           7:0]            m_axi_arlen,
    output logic             [           2:0]            m_axi_arsize,
    output logic             [           1:0]            m_axi_arburst,
    output logic             [           3:0]            m_axi_arcache,
    output logic             [           2:0]            m_axi_arprot,
    output logic                                         m_axi_arvalid,
    input  logic                                         m_axi_arready,
    input  logic             [  AXI_ID_W-1:0]            m_axi_rid,
    input  logic             [AXI_DATA_W-1:0]            m_axi_rdata,
    input  logic             [           1:0]            m_axi_rresp,
    input  logic                                         m_axi_rlast,
    input  logic                                         m_axi_rvalid,
    output logic                                         m_axi_rready,
           klt_fault_if.src                              fault,
    input  inj_req_t                                     inj,
    output logic                                         inj_done
);

  klt_pix_if #(.LANE_W(YUV_W)) y_in ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_in ();
  klt_pix_if #(.LANE_W(YUV_W)) y_out ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_out ();

  // Flatten the streams
  assign y_in.valid = y_in_valid;
  assign y_in.sof = y_in_sof;
  assign y_in.eol = y_in_eol;
  assign y_in.data = y_in_data;
  assign y_in_ready = y_in.ready;

  assign uv_in.valid = uv_in_valid;
  assign uv_in.sof = uv_in_sof;
  assign uv_in.eol = uv_in_eol;
  assign uv_in.data = uv_in_data;
  assign uv_in_ready = uv_in.ready;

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

  klt_tnr u_tnr (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .cfg          (cfg),
      .format       (format),
      .y_stride     (y_stride),
      .uv_stride    (uv_stride),
      .resp_limit   (resp_limit),
      .frame        (frame),
      .link         (link),
      .y_in         (y_in),
      .uv_in        (uv_in),
      .y_out        (y_out),
      .uv_out       (uv_out),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

endmodule
