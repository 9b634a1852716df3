rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_common_bind.sv
rtl/ingress/klt_ingress_chk.sv
rtl/ingress/klt_ingress_bind.sv
rtl/hdr/klt_hdr_chk.sv
rtl/hdr/klt_hdr_lines_chk.sv
rtl/hdr/klt_hdr_bind.sv
rtl/frontend/klt_frontend_chk.sv
rtl/frontend/klt_frontend_bind.sv
rtl/shading/klt_shading_chk.sv
rtl/shading/klt_shading_bind.sv
rtl/tone/klt_tone_chk.sv
rtl/tone/klt_tone_grid_chk.sv
rtl/tone/klt_tone_bind.sv
rtl/tone/klt_tone_grid_bind.sv
rtl/green/klt_green_chk.sv
rtl/green/klt_green_bind.sv
rtl/cdiff/klt_cdiff_chk.sv
rtl/cdiff/klt_cdiff_bind.sv
rtl/color/klt_color_chk.sv
rtl/color/klt_color_bind.sv
-f rtl/tnr/tnr_chk.f
-f rtl/tnr/fetch_chk.f
rtl/stats/klt_stats_chk.sv
rtl/stats/klt_stats_bind.sv
rtl/dma/klt_dma_chk.sv
rtl/dma/klt_dma_bind.sv
rtl/regs/klt_regs_chk.sv
rtl/regs/klt_regs_bind.sv
rtl/safety/klt_safety_chk.sv
rtl/safety/klt_safety_bind.sv
rtl/klt_isp_chk.sv
rtl/klt_isp_bind.sv
