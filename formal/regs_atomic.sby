# Shadow atomicity: the shadow set changes only at a grant, where it takes the whole
# committed set, or at a recovery repair, and the committed set (reserve) is written only
# by an apply pass. Four configuration words. Grants may come during a stage pass or a
# restore walk. Assumes no upsets (every decoder sees a codeword; encoder and decoder
# agreement is the SECDED proofs' job) and the register block's own gating of grants and
# passes. Unbounded proof by k-induction at depth 4.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top klt_regs_formal klt_pkg.sv klt_secded_pkg.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_sp.sv klt_regs_pkg.sv klt_regs_file.sv klt_regs_formal.sv
prep -top klt_regs_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/regs/klt_regs_pkg.sv
rtl/regs/klt_regs_file.sv
formal/klt_regs_formal.sv
