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
    .uncorrectable(fault.fault[FLT_ECC_DATA])
);
