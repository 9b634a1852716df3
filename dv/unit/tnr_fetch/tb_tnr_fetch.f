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
-f rtl/common/models/models.f
rtl/common/klt_skid_chk.sv
rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/common/klt_common_bind.sv
-f rtl/tnr/fetch.f
dv/tb/klt_tb_pkg.sv
dv/tb/klt_tb_injection.sv
dv/tb/klt_tb_axi_mem.sv
dv/unit/tnr_fetch/tb_tnr_fetch.sv
-f rtl/tnr/fetch_chk.f
