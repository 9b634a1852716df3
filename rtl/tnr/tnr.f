-f rtl/tnr/fetch.f
rtl/tnr/klt_tnr_weight.sv
rtl/tnr/klt_tnr_blend.sv
rtl/tnr/klt_tnr_motion.sv
rtl/tnr/klt_tnr_chroma.sv
rtl/tnr/klt_tnr_filter.sv
rtl/tnr/klt_tnr.sv
