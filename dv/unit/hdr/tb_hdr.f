rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_exp_if.sv
rtl/common/klt_lines_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
-f rtl/common/models/models.f
rtl/common/klt_skid.sv
rtl/common/klt_inj_mask.sv
-f rtl/hdr/hdr.f
dv/tb/klt_tb_injection.sv
dv/unit/hdr/tb_hdr.sv
rtl/hdr/klt_hdr_chk.sv
rtl/hdr/klt_hdr_bind.sv
