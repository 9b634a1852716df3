// Input checker binds

bind klt_ingress klt_ingress_chk u_ingress_chk (
    .clk          (clk),
    .rst          (rst),
    .restart      (restart),
    .s_axis_tready(s_axis_tready),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_sof      (out.sof),
    .out_eol      (out.eol),
    .out_data     (out.data),
    .idle         (frame.idle),
    .sof_waiting  (seq.sof_waiting),
    .grant        (seq.grant),
    .push         (push),
    .overflow     (overflow),
    .held         (held),
    .stored       (stored)
);
