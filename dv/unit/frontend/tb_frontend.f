rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
-f rtl/common/models/models.f
rtl/common/klt_skid.sv
rtl/common/klt_pwl.sv
rtl/common/klt_linebuf.sv
rtl/common/klt_inj_mask.sv
rtl/frontend/klt_frontend.sv
dv/tb/klt_tb_stream.sv
dv/tb/klt_tb_injection.sv
dv/unit/frontend/tb_frontend.sv
rtl/frontend/klt_frontend_chk.sv
rtl/frontend/klt_frontend_bind.sv
