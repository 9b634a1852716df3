rtl/common/klt_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_stats_if.sv
-f rtl/common/common.f
-f rtl/common/models/models.f
-f rtl/stats/stats.f
rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/common/klt_common_bind.sv
rtl/stats/klt_stats_chk.sv
rtl/stats/klt_stats_bind.sv
dv/unit/stats/tb_stats.sv
