// Safety manager checker bind

bind klt_safety klt_safety_chk u_safety_chk (
    .clk         (clk),
    .rst         (rst),
    .fault_p     (fault_p),
    .fault_n     (fault_n),
    .detect      (detect_d),
    .pair_mask   (ctl.safety_cfg.pair_mask),
    .grant       (grant),
    .frame_active(frame_active_q),
    .hold        (ctl.hold),
    .recovering  (recovering_q),
    .desc_valid  (desc.desc_valid),
    .desc_ready  (desc.desc_ready),
    .desc_tag    (desc.desc_tag),
    .status_valid(desc.status_valid),
    .status_ready(desc.status_ready),
    .status_tag  (desc.status_tag),
    .wdg_enable  (ctl.safety_cfg.wdg_enable),
    .wdg_service (ctl.wdg_service),
    .wdg_open    (ctl.safety_cfg.wdg_open),
    .wdg_close   (ctl.safety_cfg.wdg_close),
    .wdg_fault   (watchdog_fault),
    .test_start  (test_start),
    .desc_test   (desc.desc_test),
    .end_frame   (end_frame),
    .status_push (status_push)
);
