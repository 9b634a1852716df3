rtl/common/klt_pkg.sv
rtl/common/klt_tone_if.sv
-f rtl/common/common.f
-f rtl/common/models/models.f
rtl/tone/klt_tone_zones.sv
rtl/tone/klt_tone_build.sv
rtl/tone/klt_tone_cache_axis.sv
rtl/tone/klt_tone_cache.sv
rtl/tone/klt_tone_grid.sv
rtl/tone/klt_tone_grid_chk.sv
rtl/tone/klt_tone_grid_bind.sv
dv/unit/tone_grid/tb_tone_grid.sv
