// DMA with flat stream ports

module klt_dma_pnr
  import klt_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst,
    input  geom_cfg_t                                    geom,
    input  dma_cfg_t                                     cfg,
           klt_frame_if.unit                             frame,
           klt_desc_if.dma                               desc,
           klt_tnr_if.dma                                tnr,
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
           klt_stats_if.dma                              stats,
    output logic             [  AXI_ID_W-1:0]            m_axi_awid,
    output logic             [AXI_ADDR_W-1:0]            m_axi_awaddr,
    output logic             [           7:0]            m_axi_awlen,
    output logic             [           2:0]            m_axi_awsize,
    output logic             [           1:0]            m_axi_awburst,
    output logic             [           3:0]            m_axi_awcache,
    output logic             [           2:0]            m_axi_awprot,
    output logic                                         m_axi_awvalid,
    input  logic                                         m_axi_awready,
    output logic             [AXI_DATA_W-1:0]            m_axi_wdata,
    output logic             [          15:0]            m_axi_wstrb,
    output logic                                         m_axi_wlast,
    output logic                                         m_axi_wvalid,
    input  logic                                         m_axi_wready,
    input  logic             [  AXI_ID_W-1:0]            m_axi_bid,
    input  logic             [           1:0]            m_axi_bresp,
    input  logic                                         m_axi_bvalid,
    output logic                                         m_axi_bready,
           klt_fault_if.src                              fault,
    input  inj_req_t                                     inj,
    output logic                                         inj_done
);

  klt_pix_if #(.LANE_W(YUV_W)) y_in ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_in ();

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

  klt_dma u_dma (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .cfg          (cfg),
      .frame        (frame),
      .desc         (desc),
      .tnr          (tnr),
      .y_in         (y_in),
      .uv_in        (uv_in),
      .stats        (stats),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

endmodule
