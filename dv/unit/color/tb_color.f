rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_tbl_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/common/klt_inj_mask.sv
-f rtl/common/models/models.f
rtl/common/klt_skid.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/common/klt_common_bind.sv
rtl/color/klt_color_gamma.sv
rtl/color/klt_color.sv
dv/tb/klt_tb_injection.sv
dv/unit/color/tb_color.sv
rtl/color/klt_color_chk.sv
rtl/color/klt_color_bind.sv
