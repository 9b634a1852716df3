rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_tone_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
-f rtl/common/models/models.f
rtl/common/klt_skid.sv
rtl/common/klt_pwl.sv
rtl/common/klt_recip_rom.sv
rtl/common/klt_recip.sv
rtl/common/klt_inj_mask.sv
-f rtl/tone/tone.f
dv/tb/klt_tb_stream.sv
dv/tb/klt_tb_injection.sv
dv/unit/tone/tb_tone.sv
rtl/tone/klt_tone_chk.sv
rtl/tone/klt_tone_grid_chk.sv
rtl/tone/klt_tone_bind.sv
rtl/tone/klt_tone_grid_bind.sv
