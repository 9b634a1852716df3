// Checker binding for the colour-difference unit

bind klt_cdiff klt_cdiff_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .flush       (frame.flush),
    .idle        (frame.idle),
    .start       (start),
    .frame_done  (frame_done),
    .take        (take),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_sof      (in.sof),
    .in_eol      (in.eol),
    .in_data     (in.data),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_sof     (out.sof),
    .out_eol     (out.eol),
    .out_data    (out.data),
    .tail_blocked(w2_tail_blocked)
);
