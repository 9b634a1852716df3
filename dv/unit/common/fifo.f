rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_1r1w.sv
-f rtl/common/models/models.f
rtl/common/klt_fifo_pair.sv
rtl/common/klt_fifo.sv
rtl/common/klt_skid.sv
rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/common/klt_ram_sp.sv
rtl/common/klt_linebuf.sv
rtl/common/klt_common_bind.sv
dv/unit/common/tb_fifo_case.sv
dv/unit/common/tb_skid_case.sv
dv/unit/common/tb_klt_fifo.sv
