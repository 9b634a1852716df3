rtl/common/klt_ram_sp.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeregfile_128x64.sv
dv/unit/common/tb_ram_case.sv
dv/unit/common/tb_klt_ram.sv
