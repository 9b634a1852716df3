rtl/common/klt_crc32.sv
dv/unit/common/tb_klt_crc32.sv
