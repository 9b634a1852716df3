// Temporal noise reduction

module klt_tnr
  import klt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst,
    input  geom_cfg_t                         geom,
    input  tnr_cfg_t                          cfg,
    input  format_e                           format,
    input  logic             [          15:0] y_stride,
    input  logic             [          15:0] uv_stride,
    input  logic             [          15:0] resp_limit,
           klt_frame_if.unit                  frame,
           klt_tnr_if.unit                    link,
           klt_pix_if.snk                     y_in,
           klt_pix_if.snk                     uv_in,
           klt_pix_if.src                     y_out,
           klt_pix_if.src                     uv_out,
    output logic             [  AXI_ID_W-1:0] m_axi_arid,
    output logic             [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic             [           7:0] m_axi_arlen,
    output logic             [           2:0] m_axi_arsize,
    output logic             [           1:0] m_axi_arburst,
    output logic             [           3:0] m_axi_arcache,
    output logic             [           2:0] m_axi_arprot,
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    input  logic             [  AXI_ID_W-1:0] m_axi_rid,
    input  logic             [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic             [           1:0] m_axi_rresp,
    input  logic                              m_axi_rlast,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready,
           klt_fault_if.src                   fault,
    input  inj_req_t                          inj,
    output logic                              inj_done
);

  klt_pix_if #(.LANE_W(YUV_W)) y_ref ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_ref ();
  klt_fault_if filter_fault ();
  klt_fault_if fetch_fault ();

  logic filter_idle;
  logic filter_inj_done;
  logic fetch_busy;
  logic fetch_inj_done;

  // Reference reads
  klt_tnr_fetch u_fetch (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .format       (format),
      .y_stride     (y_stride),
      .uv_stride    (uv_stride),
      .resp_limit   (resp_limit),
      .flush        (frame.flush),
      .link         (link),
      .busy         (fetch_busy),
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
      .y_ref        (y_ref),
      .uv_ref       (uv_ref),
      .fault        (fetch_fault),
      .inj          (inj),
      .inj_done     (fetch_inj_done)
  );

  // Pixel path
  klt_tnr_filter u_filter (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .flush   (frame.flush),
      .start   (link.start),
      .use_ref (link.use_ref),
      .y_in    (y_in),
      .uv_in   (uv_in),
      .y_ref   (y_ref),
      .uv_ref  (uv_ref),
      .y_out   (y_out),
      .uv_out  (uv_out),
      .idle    (filter_idle),
      .fault   (filter_fault),
      .inj     (inj),
      .inj_done(filter_inj_done)
  );

  // Merge the two reports
  logic [CORR_W:0] corrected_sum;

  assign corrected_sum = (CORR_W + 1)'(filter_fault.corrected) + (CORR_W + 1)'(fetch_fault.corrected);
  assign fault.corrected = corrected_sum[CORR_W] ? '1 : corrected_sum[CORR_W-1:0];
  assign fault.fault = filter_fault.fault | fetch_fault.fault;

  assign inj_done = filter_inj_done || fetch_inj_done;
  assign frame.idle = filter_idle && !fetch_busy;

endmodule
