rtl/common/klt_recip_rom.sv
rtl/common/klt_recip.sv
dv/unit/common/tb_klt_recip.sv
