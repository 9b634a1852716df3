# DMA beat conservation with a 2-word statistics block, 4-word plane and
# statistics FIFOs, 2-entry burst queues and a 4-entry W order queue, at 16x2
# frames and fixed addresses, so that statistics and record beats reach W
# within the bound. The ECC flags of every FIFO and queue and the ledger's
# parity flag are free.
#   words  bounded, depth 33: words pushed into each of the three FIFOs
#          equal words sent on W, dropped, cleared or drained and still
#          held; every loaded W beat is sent exactly once
#   taken  bounded, depth 33: the beats that the W engine takes from each
#          of the four sources, the record included, never exceed the beats
#          of the bursts it has started and equal them between bursts
#   reach  cover, depth 33: a statistics beat and a record beat are loaded
#          on W and a record is answered within the bound
# The burst beats and the ledger are checked to depth 33 in dma_beats_burst.
[tasks]
words count
taken count
reach

[options]
count: mode bmc
count: depth 33
reach: mode cover
reach: depth 33

[engines]
count: abc bmc3
reach: btor btormc

[script]
words: read_slang -D SMALL_BLOCK -D CHECK_WORDS --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
taken: read_slang -D SMALL_BLOCK -D CHECK_TAKEN --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
reach: read_slang -D SMALL_BLOCK -D REACH_STATS --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
prep -top dma_beats_formal
flatten
cutpoint w:*.u_data.corrected w:*.u_data.uncorrectable w:*.u_burst.corrected w:*.u_burst.uncorrectable w:*.u_w_order.corrected w:*.u_w_order.uncorrectable w:*.u_b_order.corrected w:*.u_b_order.uncorrectable w:*.u_ledger.corrected w:*.u_ledger.uncorrectable

[files]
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
rtl/common/klt_fifo.sv
rtl/common/klt_skid.sv
rtl/common/klt_crc32.sv
rtl/common/klt_inj_mask.sv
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
formal/dma_beats_formal.sv
