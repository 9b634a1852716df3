// Kloten-ISP top level

module klt_isp
  import klt_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // Sensor stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [          31:0] s_axis_tdata,
    input  logic [           3:0] s_axis_tkeep,
    input  logic [           0:0] s_axis_tuser,
    input  logic                  s_axis_tlast,
    input  logic [           1:0] s_axis_tdest,
    // Memory write master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [          15:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    // Memory read master
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    // Host
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,
    // Safety
    output logic                  fault_p,
    output logic                  fault_n
);

  localparam int unsigned PIPE_UNITS = 10;
  localparam int unsigned FAULT_UNITS = 12;
  localparam int unsigned INJ_UNITS = 11;

  logic rst;
  cfg_t cfg;
  logic flush;
  logic frame_done;
  logic [PIPE_UNITS-1:0] unit_idle;
  logic [FAULT_UNITS-1:0][FAULT_W-1:0] unit_fault;
  logic [FAULT_UNITS-1:0][CORR_W-1:0] unit_corrected;
  inj_req_t inj;
  logic [INJ_UNITS-1:0] unit_inj_done;
  logic inj_done;

  // Streams between units
  klt_exp_if raw_pix ();
  klt_pix_if #(.LANE_W(LIN_W)) hdr_pix ();
  klt_pix_if #(.LANE_W(LIN_W)) lin_pix ();
  klt_pix_if #(.LANE_W(LIN_W)) shd_pix ();
  klt_pix_if #(.LANE_W(PIX_W)) tone_pix ();
  klt_pix_if #(.LANE_W(2 * PIX_W)) grn_pix ();
  klt_pix_if #(.LANE_W(3 * PIX_W)) rgb_pix ();
  klt_pix_if #(.LANE_W(YUV_W)) y_pix ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_pix ();
  klt_pix_if #(.LANE_W(YUV_W)) y_tnr ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_tnr ();

  // Control links
  klt_frame_if ingress_frame ();
  klt_frame_if hdr_frame ();
  klt_frame_if frontend_frame ();
  klt_frame_if shading_frame ();
  klt_frame_if tone_frame ();
  klt_frame_if green_frame ();
  klt_frame_if cdiff_frame ();
  klt_frame_if color_frame ();
  klt_frame_if tnr_frame ();
  klt_frame_if stats_frame ();
  klt_frame_if dma_frame ();
  klt_fault_if ingress_fault ();
  klt_fault_if hdr_fault ();
  klt_fault_if frontend_fault ();
  klt_fault_if shading_fault ();
  klt_fault_if tone_fault ();
  klt_fault_if green_fault ();
  klt_fault_if cdiff_fault ();
  klt_fault_if color_fault ();
  klt_fault_if tnr_fault ();
  klt_fault_if stats_fault ();
  klt_fault_if dma_fault ();
  klt_fault_if regs_fault ();
  klt_seq_if seq ();
  klt_tone_if tone_link ();
  klt_tnr_if tnr_link ();
  klt_desc_if desc ();
  klt_stats_if stats ();
  klt_ctl_if ctl ();
  klt_lines_if exposure_lines ();
  klt_tbl_if #(
      .LANES (SHD_BANKS),
      .ADDR_W(9),
      .DATA_W(2 * SHD_GAIN_W)
  ) shd_tbl ();
  klt_tbl_if #(
      .LANES (2),
      .ADDR_W(8),
      .DATA_W(2 * GAMMA_W)
  ) gam_tbl ();

  // Reset
  klt_rst_sync u_rst_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  // Frame control fan-out; the ingress and the DMA end frames through seq and desc
  assign ingress_frame.flush = 1'b0;
  assign hdr_frame.flush = flush;
  assign frontend_frame.flush = flush;
  assign shading_frame.flush = flush;
  assign tone_frame.flush = flush;
  assign green_frame.flush = flush;
  assign cdiff_frame.flush = flush;
  assign color_frame.flush = flush;
  assign tnr_frame.flush = flush;
  assign stats_frame.flush = flush;
  assign dma_frame.flush = 1'b0;

  // Pixel units and statistics only. The DMA stays busy until the record of
  // the frame is written, and that record waits for the frame end, so its
  // idle must not hold the frame end or the grant. The statistics idle also
  // says that the bank the next frame will fill has been read out. Units added
  // later go last, so the bits of the older units keep their places.
  assign unit_idle = {
    tnr_frame.idle,
    tone_frame.idle,
    hdr_frame.idle,
    stats_frame.idle,
    color_frame.idle,
    cdiff_frame.idle,
    green_frame.idle,
    shading_frame.idle,
    frontend_frame.idle,
    ingress_frame.idle
  };

  // Fault collection
  assign unit_fault = {
    tnr_fault.fault,
    tone_fault.fault,
    hdr_fault.fault,
    stats_fault.fault,
    regs_fault.fault,
    dma_fault.fault,
    color_fault.fault,
    cdiff_fault.fault,
    green_fault.fault,
    shading_fault.fault,
    frontend_fault.fault,
    ingress_fault.fault
  };
  assign unit_corrected = {
    tnr_fault.corrected,
    tone_fault.corrected,
    hdr_fault.corrected,
    stats_fault.corrected,
    regs_fault.corrected,
    dma_fault.corrected,
    color_fault.corrected,
    cdiff_fault.corrected,
    green_fault.corrected,
    shading_fault.corrected,
    frontend_fault.corrected,
    ingress_fault.corrected
  };

  // Injection acknowledge from the units that hold protected RAMs
  assign inj_done = |unit_inj_done;

  klt_ingress u_ingress (
      .clk          (clk),
      .rst          (rst),
      .geom         (cfg.geom),
      .cfg          (cfg.ingress),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .seq          (seq),
      .frame        (ingress_frame),
      .out          (raw_pix),
      .fault        (ingress_fault),
      .inj          (inj),
      .inj_done     (unit_inj_done[0])
  );

  klt_hdr u_hdr (
      .clk     (clk),
      .rst     (rst),
      .geom    (cfg.geom),
      .cfg     (cfg.hdr),
      .frame   (hdr_frame),
      .in      (raw_pix),
      .out     (hdr_pix),
      .lines   (exposure_lines),
      .fault   (hdr_fault),
      .inj     (inj),
      .inj_done(unit_inj_done[8])
  );

  klt_frontend u_frontend (
      .clk  (clk),
      .rst  (rst),
      .geom (cfg.geom),
      .cfg  (cfg.frontend),
      .frame(frontend_frame),
      .in   (hdr_pix),
      .out  (lin_pix),
      .fault(frontend_fault),
      .inj  (inj),
      .inj_done(unit_inj_done[1])
  );

  klt_shading u_shading (
      .clk  (clk),
      .rst  (rst),
      .geom (cfg.geom),
      .cfg  (cfg.shading),
      .frame(shading_frame),
      .tbl  (shd_tbl),
      .in   (lin_pix),
      .out  (shd_pix),
      .fault(shading_fault),
      .inj  (inj),
      .inj_done(unit_inj_done[2])
  );

  klt_tone u_tone (
      .clk     (clk),
      .rst     (rst),
      .geom    (cfg.geom),
      .cfg     (cfg.tone),
      .frame   (tone_frame),
      .seq     (tone_link),
      .in      (shd_pix),
      .out     (tone_pix),
      .fault   (tone_fault),
      .inj     (inj),
      .inj_done(unit_inj_done[9])
  );

  klt_green u_green (
      .clk  (clk),
      .rst  (rst),
      .geom (cfg.geom),
      .cfg  (cfg.green),
      .frame(green_frame),
      .in   (tone_pix),
      .out  (grn_pix),
      .fault(green_fault),
      .inj  (inj),
      .inj_done(unit_inj_done[3])
  );

  klt_cdiff u_cdiff (
      .clk  (clk),
      .rst  (rst),
      .geom (cfg.geom),
      .cfg  (cfg.cdiff),
      .frame(cdiff_frame),
      .in   (grn_pix),
      .out  (rgb_pix),
      .fault(cdiff_fault),
      .inj  (inj),
      .inj_done(unit_inj_done[4])
  );

  klt_color u_color (
      .clk     (clk),
      .rst     (rst),
      .geom    (cfg.geom),
      .cfg     (cfg.color),
      .frame   (color_frame),
      .tbl     (gam_tbl),
      .in      (rgb_pix),
      .y_out   (y_pix),
      .uv_out  (uv_pix),
      .fault   (color_fault),
      .inj     (inj),
      .inj_done(unit_inj_done[5])
  );

  klt_tnr u_tnr (
      .clk          (clk),
      .rst          (rst),
      .geom         (cfg.geom),
      .cfg          (cfg.tnr),
      .format       (cfg.dma.format),
      .y_stride     (cfg.dma.y_stride),
      .uv_stride    (cfg.dma.uv_stride),
      .resp_limit   (cfg.dma.resp_limit),
      .frame        (tnr_frame),
      .link         (tnr_link),
      .y_in         (y_pix),
      .uv_in        (uv_pix),
      .y_out        (y_tnr),
      .uv_out       (uv_tnr),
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
      .fault        (tnr_fault),
      .inj          (inj),
      .inj_done     (unit_inj_done[10])
  );

  klt_stats u_stats (
      .clk       (clk),
      .rst       (rst),
      .geom      (cfg.geom),
      .cfg       (cfg.stats),
      .frame     (stats_frame),
      .in        (rgb_pix),
      .frame_done(frame_done),
      .rd        (stats),
      .inj       (inj),
      .inj_done  (unit_inj_done[7]),
      .fault     (stats_fault)
  );

  klt_dma u_dma (
      .clk          (clk),
      .rst          (rst),
      .geom         (cfg.geom),
      .cfg          (cfg.dma),
      .frame        (dma_frame),
      .desc         (desc),
      .tnr          (tnr_link),
      .y_in         (y_tnr),
      .uv_in        (uv_tnr),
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
      .fault        (dma_fault),
      .inj          (inj),
      .inj_done     (unit_inj_done[6])
  );

  klt_regs u_regs (
      .clk     (clk),
      .rst     (rst),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg_out (cfg),
      .shd_tbl (shd_tbl),
      .gam_tbl (gam_tbl),
      .ctl     (ctl),
      .fault   (regs_fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

  klt_safety #(
      .PIPE_UNITS (PIPE_UNITS),
      .FAULT_UNITS(FAULT_UNITS)
  ) u_safety (
      .clk           (clk),
      .rst           (rst),
      .test_pair     (cfg.ingress.test_pair),
      .geom          (cfg.geom),
      .dma_cfg       (cfg.dma),
      .tnr_enable    (cfg.tnr.enable),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .lines         (exposure_lines),
      .tone          (tone_link),
      .tnr           (tnr_link),
      .flush         (flush),
      .unit_idle     (unit_idle),
      .unit_fault    (unit_fault),
      .unit_corrected(unit_corrected),
      .input_line_end(s_axis_tvalid && s_axis_tready && s_axis_tlast),
      .frame_done    (frame_done),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
  );

endmodule
