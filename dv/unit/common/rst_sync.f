rtl/common/klt_rst_sync.sv
dv/unit/common/tb_klt_rst_sync.sv
