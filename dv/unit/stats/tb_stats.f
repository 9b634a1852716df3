rtl/common/klt_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_stats_if.sv
-f rtl/common/common.f
rtl/common/models/fakeram7_64x21.sv
rtl/common/models/fakeram7_64x25.sv
rtl/common/models/fakeram7_64x28.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_256x34.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_2048x39.sv
-f rtl/stats/stats.f
rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/common/klt_common_bind.sv
rtl/stats/klt_stats_chk.sv
rtl/stats/klt_stats_bind.sv
dv/unit/stats/tb_stats.sv
