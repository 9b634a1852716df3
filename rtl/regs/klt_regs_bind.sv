// Register block checker bind

bind klt_regs klt_regs_chk u_regs_chk (
    .clk          (clk),
    .rst          (rst),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .busy         (busy_q),
    .config_write (file_we),
    .pass_busy    (file_busy),
    .grant_load   (file_grant),
    .repair       (file_repair),
    .shadow_repair(u_file.complete && u_file.sweeping && u_file.shad_dbl),
    .shadow_fault (|u_file.shadow_dbl_q),
    .scrub_write  (u_file.complete && u_file.sweeping && (u_file.resv_corr || u_file.resv_dbl)),
    .applying     (u_file.mode_q == u_file.MODE_APPLY),
    .reserve      (u_file.reserve),
    .cfg_out      (cfg_out),
    .shd_valid    (shd_tbl.valid),
    .gam_valid    (gam_tbl.valid),
    .table_idle   (!shd_busy && !gam_busy)
);
