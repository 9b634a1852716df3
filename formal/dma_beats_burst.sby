# Burst beats and the issued burst ledger, with the FIFO and queue sizes,
# frames and addresses of the jobs dma_beats and dma_beats_block (with the
# 2-word statistics block). The ECC flags of every FIFO and queue and the
# ledger's check flags are free. These properties follow each W order entry
# and each ledger entry through its check bits, and each BMC step past 18
# takes about twice the one before, so they are bounded at depth 24 (owed,
# ledger) and 27 (block_owed, block_ledger), short of the 30 and 33 of the
# count tasks.
#   owed    bounded: the bursts sent on AW are owed their AWLEN + 1 beats
#           and one WLAST, no beat or WLAST is loaded without one owed, and
#           none is owed once the W engine is idle with no sent burst left
#           to start
#   ledger  bounded: the ledger names every intact W order entry of a sent
#           burst, with its source and length
[tasks]
owed
ledger
block_owed block
block_ledger block

[options]
mode bmc
~block: depth 24
block: depth 27

[engines]
abc bmc3

[script]
owed: read_slang -D CHECK_OWED --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
ledger: read_slang -D CHECK_LEDGER --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
block_owed: read_slang -D SMALL_BLOCK -D CHECK_OWED --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
block_ledger: read_slang -D SMALL_BLOCK -D CHECK_LEDGER --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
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
rtl/common/klt_ram_sp.sv
rtl/common/models/fakeram7_64x21.sv
rtl/common/models/fakeram7_64x25.sv
rtl/common/models/fakeram7_64x28.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_256x34.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/klt_fifo_pair.sv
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
