rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_tbl_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
-f rtl/common/models/models.f
rtl/common/klt_skid.sv
rtl/common/klt_inj_mask.sv
rtl/shading/klt_shading_grid.sv
rtl/shading/klt_shading_rows.sv
rtl/shading/klt_shading.sv
dv/tb/klt_tb_stream.sv
dv/tb/klt_tb_injection.sv
dv/unit/shading/tb_shading.sv
rtl/shading/klt_shading_chk.sv
rtl/shading/klt_shading_bind.sv
