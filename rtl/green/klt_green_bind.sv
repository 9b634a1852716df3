// Green reconstruction checker bind

bind klt_green klt_green_chk u_green_chk (
    .clk      (clk),
    .rst      (rst),
    .flush    (frame.flush),
    .width    (geom.width),
    .height   (geom.height),
    .idle     (frame.idle),
    .in_valid (in.valid),
    .in_ready (in.ready),
    .in_sof   (in.sof),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_sof  (out.sof),
    .out_eol  (out.eol),
    .out_data (out.data),
    .out_case (result_case)
);
