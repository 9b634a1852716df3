rtl/common/klt_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_exp_if.sv
rtl/common/klt_lines_if.sv
rtl/common/klt_tone_if.sv
rtl/common/klt_tbl_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_stats_if.sv
rtl/common/klt_ctl_if.sv
rtl/common/klt_tnr_if.sv
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/hdr/hdr.f
-f rtl/frontend/frontend.f
-f rtl/shading/shading.f
-f rtl/tone/tone.f
-f rtl/green/green.f
-f rtl/cdiff/cdiff.f
-f rtl/color/color.f
-f rtl/tnr/tnr.f
-f rtl/stats/stats.f
-f rtl/dma/dma.f
-f rtl/regs/regs.f
-f rtl/safety/safety.f
rtl/klt_isp.sv
