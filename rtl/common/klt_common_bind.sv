// Checker binds for the common modules

bind klt_fifo klt_fifo_chk u_fifo_chk (
    .clk  (clk),
    .rst  (rst),
    .clear(clear),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty)
);

bind klt_skid klt_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind klt_linebuf klt_linebuf_chk #(
    .K(K)
) u_linebuf_chk (
    .clk          (clk),
    .rst          (rst),
    .clear        (clear),
    .accept       (accept),
    .in_first     (in_first),
    .in_gen       (in_gen),
    .word_select  (word_select),
    .word_selected(word_selected),
    .word_write   (word_write),
    .word_flags   (word_flags)
);
