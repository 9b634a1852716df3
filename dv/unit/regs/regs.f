rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_tbl_if.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_stats_if.sv
rtl/common/klt_ctl_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_inj_mask.sv
rtl/common/klt_ram_sp.sv
rtl/common/models/fakeram7_64x21.sv
rtl/common/models/fakeram7_64x25.sv
rtl/common/models/fakeram7_64x28.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_256x34.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_2048x39.sv
-f rtl/regs/regs.f
dv/unit/regs/tb_regs.sv
rtl/regs/klt_regs_chk.sv
rtl/regs/klt_regs_bind.sv
