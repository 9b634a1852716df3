rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
dv/unit/common/klt_secded_chk.sv
dv/unit/common/tb_secded_case.sv
dv/unit/common/tb_klt_secded.sv
dv/unit/common/tb_secded_bind.sv
