// Register block checker bind

bind klt_regs klt_regs_chk u_regs_chk (
    .clk(clk),
    .rst(rst),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pready(pready),
    .pslverr(pslverr),
    .busy(busy_q),
    .config_write(file_we),
    .set_busy(u_file.mode_q == u_file.MODE_APPLY || u_file.mode_q == u_file.MODE_REPAIR),
    .grant_load(file_grant),
    .repair(file_repair),
    .shadow_repair(u_file.complete && u_file.sweeping && u_file.shad_dbl),
    .shadow_fault(|u_file.shadow_dbl_q),
    .scrub_write(u_file.complete && u_file.sweeping && (u_file.resv_corr || u_file.resv_dbl)),
    .applying(u_file.mode_q == u_file.MODE_APPLY),
    .reserve(u_file.reserve),
    .cfg_out(cfg_out),
    .shd_valid(shd_tbl.valid),
    .gam_valid(gam_tbl.valid),
    .table_idle(!shd_busy && !gam_busy),
    .host_write_walked(u_file.host_we && u_file.host_slot == u_file.walk_q &&
                       u_file.sweeping && u_file.step_q != 2'd0),
    .write_back_stalled(u_file.stall),
    .host_meets_pass(u_file.host_port && u_file.streaming),
    .pass_waits_step(state_q == CMT_IDLE && !file_quiet && (repair_pending_q ||
                     (busy_q && !staged_q) || (staged_q && ctl.commit_allow))),
    .grant_meets_scrub(file_grant && u_file.complete && u_file.sweeping && u_file.shad_write),
    .repair_meets_scrub(u_file.mode_q == u_file.MODE_REPAIR && u_file.complete &&
                        (u_file.shad_corr || u_file.shad_dbl)),
    .host_meets_table_scrub((u_shading.host_req && u_shading.scrub_read_q) ||
                            (u_gamma.host_req && u_gamma.scrub_read_q)),
    .host_write_table_scrubbed((u_shading.host_req && u_shading.host_we &&
                                u_shading.scrub_read_q &&
                                u_shading.host_addr == u_shading.scrub_addr_q) ||
                               (u_gamma.host_req && u_gamma.host_we && u_gamma.scrub_read_q &&
                                u_gamma.host_addr == u_gamma.scrub_addr_q)),
    .host_waits_table_pass(u_apb.access && u_apb.table_access && u_apb.wait_state),
    .repair_during_commit(ctl.repair && (state_q == CMT_STAGE || state_q == CMT_APPLY)),
    .commit_during_repair(busy_q && state_q == CMT_REPAIR),
    .inj_applied((ctl.inj_arm && ctl.inj_done) || u_apb.regs_inj_done || (inj.arm && inj_done))
);
