# Recovery bound: with a register block that answers a repair within 8 cycles, the
# sequencer leaves recovery at most 9 cycles after entering it, from any reachable
# state and for any fault, frame and host input. k-induction at depth 20.
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang --top klt_safety_formal klt_pkg.sv klt_seq_if.sv klt_desc_if.sv klt_ctl_if.sv klt_safety.sv klt_safety_hookup.sv klt_safety_formal.sv
prep -top klt_safety_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_ctl_if.sv
rtl/safety/klt_safety.sv
formal/klt_safety_hookup.sv
formal/klt_safety_formal.sv
