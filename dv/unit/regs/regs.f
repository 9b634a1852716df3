+incdir+dv/tb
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
rtl/common/klt_tnr_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_inj_mask.sv
rtl/common/klt_ram_sp.sv
-f rtl/common/models/models.f
-f rtl/regs/regs.f
dv/unit/regs/tb_regs.sv
rtl/regs/klt_regs_chk.sv
rtl/regs/klt_regs_bind.sv
