// Merge unit binds

bind klt_hdr klt_hdr_chk #(
    .LATENCY(LATENCY)
) u_hdr_chk (
    .clk(clk),
    .rst(rst),
    .flush(frame.flush),
    .exposures(count),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_sof(out.sof),
    .out_eol(out.eol),
    .out_data(out.data),
    .idle(frame.idle),
    .live(live),
    .beat_last(beat_last),
    .beat_data(skid_data),
    .store_write(store_write),
    .store_read(store_read),
    .bank_write(u_store.bank_write),
    .bank_read(u_store.bank_read),
    .marked(u_store.marked),
    .pipe_valid(pipe_valid),
    .weight(u_merge.weight),
    .clip_taken({
      u_merge.g_lane[1].u_second.sum_clip && u_merge.g_lane[1].u_second.sum_bound > u_merge.g_lane[1].u_second.sum,
      u_merge.g_lane[0].u_second.sum_clip && u_merge.g_lane[0].u_second.sum_bound > u_merge.g_lane[0].u_second.sum,
      u_merge.g_lane[1].u_first.sum_clip && u_merge.g_lane[1].u_first.sum_bound > u_merge.g_lane[1].u_first.sum,
      u_merge.g_lane[0].u_first.sum_clip && u_merge.g_lane[0].u_first.sum_bound > u_merge.g_lane[0].u_first.sum
    }),
    .corrected(fault.corrected),
    .uncorrectable(fault.fault[FLT_ECC_DATA]),
    .width(geom.width),
    .height(geom.height),
    .take(take),
    .beat_sof(skid_sof),
    .beat_eol(skid_eol),
    .beat_exposure(skid_exposure),
    .store_addr(u_store.addr),
    .lines(lines.lines)
);

bind klt_safety klt_hdr_lines_chk #(
    .COPY_A  (INJ_EXPOSURE_A),
    .COPY_END(INJ_COUNTERS)
) u_hdr_lines_chk (
    .clk           (clk),
    .rst           (rst),
    .lines         (lines.lines),
    .copy_a        (exposure_a_q),
    .copy_b        (exposure_b_q),
    .counter_inject(counter_inject),
    .inj_target    (ctl.inj_target),
    .inj_bit       (ctl.inj_bit[3:0]),
    .recovering    (recovering_q),
    .recovery_start(recovery_start),
    .counter_fault (own_faults[FLT_COUNTER])
);
