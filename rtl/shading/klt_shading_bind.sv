// Shading binds

bind klt_shading klt_shading_chk u_shading_chk (
    .clk         (clk),
    .rst         (rst),
    .flush       (frame.flush),
    .width       (geom.width),
    .height      (geom.height),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_sof     (out.sof),
    .out_eol     (out.eol),
    .out_data    (out.data),
    .idle        (frame.idle),
    .table_access(tbl.valid && tbl.ready),
    .engine_read (engine_read),
    .engine_ready(engine_ready),
    .engine_swap (engine_swap)
);
