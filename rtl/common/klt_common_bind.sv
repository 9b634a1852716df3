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

bind klt_fifo_pair klt_fifo_pair_chk #(
    .DEPTH     (DEPTH),
    .HEAD_DEPTH(HEAD_DEPTH)
) u_fifo_pair_chk (
    .clk           (clk),
    .rst           (rst),
    .pair_done     (pair_done),
    .pending_valid (pending_valid),
    .write_issue   (write_issue),
    .bypass        (bypass),
    .read_issue    (read_issue),
    .read_flight   (read_flight),
    .assembly_valid(assembly_valid),
    .ram_pairs     (ram_pairs),
    .head_count    (head_count),
    .count         (count)
);
