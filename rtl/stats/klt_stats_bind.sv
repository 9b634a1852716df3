// Statistics unit checker bind

bind klt_stats klt_stats_chk u_chk (
    .clk             (clk),
    .rst             (rst),
    .flush           (frame.flush),
    .idle            (frame.idle),
    .in_valid        (in.valid),
    .in_ready        (in.ready),
    .in_sof          (in.sof),
    .frame_done      (frame_done),
    .complete        (complete),
    .complete_waiting(bank_state[0] == BANK_COMPLETE || bank_state[1] == BANK_COMPLETE),
    .bank_valid      (rd.bank_valid),
    .bank            (rd.bank),
    .release_bank    (rd.release_bank),
    .rd_en           (rd.rd_en),
    .rd_addr         (rd.rd_addr),
    .corrected       (fault.corrected),
    .pipe_busy       (valid1 || hist_busy || state != FRAME_IDLE),
    .shadow_load     (u_zone.shadow_load),
    .shadow_full     (u_zone.shadow_full),
    .shadow_last     (u_zone.drain_zone == '1),
    .ram_write       (u_zone.write_valid),
    .ram_write_bank  (u_zone.write_bank),
    .ram_read        (read_zone)
);
