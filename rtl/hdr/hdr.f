rtl/hdr/klt_hdr_store.sv
rtl/hdr/klt_hdr_blend.sv
rtl/hdr/klt_hdr_merge.sv
rtl/hdr/klt_hdr.sv
