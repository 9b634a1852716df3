rtl/regs/klt_regs_pkg.sv
rtl/regs/klt_regs_file.sv
rtl/regs/klt_regs_table.sv
rtl/regs/klt_regs_apb.sv
rtl/regs/klt_regs.sv
