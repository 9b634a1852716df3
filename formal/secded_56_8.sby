# SECDED 56/8: every single flip corrected, every double flip flagged.
# The design has no state, so a bounded check of depth 1 covers every input.
[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -G DATA_W=56 -G CHECK_W=8 --top klt_secded_formal klt_secded_pkg.sv klt_secded_enc.sv klt_secded_dec.sv klt_secded_formal.sv
prep -top klt_secded_formal

[files]
rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
formal/klt_secded_formal.sv
