rtl/common/klt_pkg.sv
rtl/common/klt_pwl.sv
dv/unit/common/tb_pwl_case.sv
dv/unit/common/tb_klt_pwl.sv
