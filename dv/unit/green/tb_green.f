rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
-f rtl/common/models/models.f
rtl/common/klt_skid.sv
rtl/common/klt_linebuf.sv
rtl/common/klt_inj_mask.sv
rtl/common/klt_recip_rom.sv
rtl/common/klt_recip.sv
rtl/green/klt_green_interp.sv
rtl/green/klt_green.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/green/klt_green_chk.sv
rtl/green/klt_green_bind.sv
dv/tb/klt_tb_injection.sv
dv/unit/green/tb_klt_green.sv
