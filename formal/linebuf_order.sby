# Line-buffer order at 64-pixel lines (32 words), K = 4: no row is read before
# it is written or overwritten before it is read, reads come only from flagged
# RAMs, and every word of a row uses its own column address. Rows of 1 to 32
# words, heights 5 to 15, free stalls, gaps, clears and aborts. Unbounded proof
# by k-induction with k = 4.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top klt_linebuf_formal klt_pkg.sv klt_secded_pkg.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_sp.sv klt_linebuf.sv klt_linebuf_formal.sv
prep -top klt_linebuf_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/common/klt_linebuf.sv
formal/klt_linebuf_formal.sv
