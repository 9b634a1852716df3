// Block-level checker bind

bind klt_isp klt_isp_chk u_isp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rst(rst),
    .s_axis_tvalid(s_axis_tvalid),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .aw_take(m_axi_awvalid && m_axi_awready),
    .b_take(m_axi_bvalid && m_axi_bready),
    .grant(seq.grant),
    .bayer(cfg.geom.bayer),
    .format(cfg.dma.format),
    .exposures(cfg.hdr.exposures),
    .inj_arm(u_regs.u_apb.inj_arm_q),
    .inj_kind(u_regs.u_apb.inj_kind_q),
    .inj_target(u_regs.u_apb.inj_target_q),
    .inj_applied   ((ctl.inj_arm && ctl.inj_done) || u_regs.u_apb.regs_inj_done ||
                    (inj.arm && inj_done)),
    .commit_request(u_regs.commit_request),
    .commit_start(u_regs.file_stage),
    .commit_failed(ctl.commit_failed),
    .frame_active(ctl.frame_active),
    .lock_refused  (u_regs.u_apb.go && u_regs.u_apb.pwrite && u_regs.u_apb.locked &&
                    u_regs.u_apb.lockable_q && !u_regs.u_apb.busy)
);
