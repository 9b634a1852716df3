rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_tnr_if.sv
rtl/common/klt_stats_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_1r1w.sv
-f rtl/common/models/models.f
rtl/common/klt_ram_sp.sv
rtl/common/klt_fifo_pair.sv
rtl/common/klt_fifo.sv
rtl/common/klt_skid.sv
rtl/common/klt_crc32.sv
rtl/common/klt_inj_mask.sv
rtl/common/klt_fifo_chk.sv
rtl/common/klt_fifo_pair_chk.sv
rtl/common/klt_skid_chk.sv
rtl/common/klt_linebuf_chk.sv
rtl/dma/klt_dma_pkg.sv
rtl/dma/klt_dma_intake.sv
rtl/dma/klt_dma_plane.sv
rtl/dma/klt_dma_stats.sv
rtl/dma/klt_dma_ledger.sv
rtl/dma/klt_dma_issue.sv
rtl/dma/klt_dma_write.sv
rtl/dma/klt_dma_record.sv
rtl/dma/klt_dma_slots.sv
rtl/dma/klt_dma_rows.sv
rtl/dma/klt_dma.sv
dv/unit/dma/tb_dma.sv
rtl/common/klt_common_bind.sv
rtl/dma/klt_dma_chk.sv
rtl/dma/klt_dma_bind.sv
