rtl/tone/klt_tone_rom.sv
rtl/tone/klt_tone_luma.sv
rtl/tone/klt_tone_weight.sv
rtl/tone/klt_tone_apply.sv
rtl/tone/klt_tone_lines.sv
rtl/tone/klt_tone_zones.sv
rtl/tone/klt_tone_build.sv
rtl/tone/klt_tone_cache_axis.sv
rtl/tone/klt_tone_cache.sv
rtl/tone/klt_tone_grid.sv
rtl/tone/klt_tone.sv
