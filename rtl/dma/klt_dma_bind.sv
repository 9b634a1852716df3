// DMA checker bind

bind klt_dma klt_dma_chk u_dma_chk (
    .clk          (clk),
    .rst          (rst),
    .awaddr       (m_axi_awaddr),
    .awlen        (m_axi_awlen),
    .awvalid      (m_axi_awvalid),
    .awready      (m_axi_awready),
    .wdata        (m_axi_wdata),
    .wlast        (m_axi_wlast),
    .wvalid       (m_axi_wvalid),
    .wready       (m_axi_wready),
    .bvalid       (m_axi_bvalid),
    .bready       (m_axi_bready),
    .idle         (idle),
    .issue        (issue),
    .issue_source (issue_source),
    .issue_len    (issue_len),
    .word_push    (data_push),
    .data_pop     (data_pop),
    .data_count   (data_count),
    .beat_send    (beat_send),
    .beat_drop    (beat_drop),
    .burst_source (burst_source),
    .burst_aborted(aborted[burst_record_slot])
);
