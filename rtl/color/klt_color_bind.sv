// Colour unit checker bind

bind klt_color klt_color_chk u_color_chk (
    .clk     (clk),
    .rst     (rst),
    .flush   (frame.flush),
    .idle    (frame.idle),
    .in_valid(in.valid),
    .in_ready(in.ready),
    .in_sof  (in.sof),
    .y_valid (y_out.valid),
    .y_ready (y_out.ready),
    .y_sof   (y_out.sof),
    .y_eol   (y_out.eol),
    .y_data  (y_out.data),
    .uv_valid(uv_out.valid),
    .uv_ready(uv_out.ready),
    .uv_sof  (uv_out.sof),
    .uv_eol  (uv_out.eol),
    .uv_data (uv_out.data)
);
