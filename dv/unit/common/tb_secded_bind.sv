// SECDED checker bind

bind tb_secded_case klt_secded_chk #(
    .DATA_W (DATA_W),
    .CHECK_W(CHECK_W)
) u_chk (
    .clk          (clk),
    .data         (data),
    .flips        (flips),
    .decoded      (decoded),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
