rtl/common/klt_ram_sp.sv
rtl/common/klt_ram_1r1w.sv
-f rtl/common/models/models.f
dv/unit/common/tb_ram_case.sv
dv/unit/common/tb_klt_ram.sv
