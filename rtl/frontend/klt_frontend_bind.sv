// Front-end binds

bind klt_frontend klt_frontend_chk u_frontend_chk (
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
    .en          (en),
    .lb_valid    (lb_valid),
    .cur_valid   (cur_valid),
    .cur_last    (cur_last),
    .linear_input(cfg.linear_input)
);
