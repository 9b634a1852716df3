rtl/common/klt_pkg.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_ctl_if.sv
rtl/common/klt_tnr_if.sv
rtl/common/klt_lines_if.sv
rtl/common/klt_tone_if.sv
rtl/regs/klt_regs_pkg.sv
rtl/safety/klt_safety_ref.sv
rtl/safety/klt_safety.sv
formal/klt_safety_hookup.sv
