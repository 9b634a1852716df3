rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/klt_linebuf.sv
rtl/common/klt_fifo_pair.sv
rtl/common/klt_fifo.sv
rtl/common/klt_skid.sv
rtl/common/klt_pwl.sv
rtl/common/klt_recip_rom.sv
rtl/common/klt_recip.sv
rtl/common/klt_crc32.sv
rtl/common/klt_rst_sync.sv
rtl/common/klt_inj_mask.sv
