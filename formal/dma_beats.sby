# DMA beat conservation with 8-word plane FIFOs, 4-entry burst queues, a
# 16-word statistics FIFO and an 8-entry W order queue, at 64x16 frames or at
# 16x2 frames, whose statistics block starts within the bound. The ECC flags
# of every FIFO and queue and the ledger's check flags are free, so
# double-bit errors may abort a frame, or every held frame, in any cycle.
#   count  bounded, depth 30: words pushed into each of the three FIFOs
#          equal words sent on W, dropped for aborted frames, cleared from a
#          stopped block or popped in a drain, and still held; the beats
#          that the W engine takes from each source never exceed the beats
#          of the bursts it has started and equal them between bursts;
#          every loaded W beat is sent exactly once
#   data   bounded, depth 20: every property of the harness, and with every
#          beat numbered, a chosen word of a chosen plane leaves on W
#          unchanged and in its place, so no word is lost, duplicated or
#          reordered; one task per plane and format, at 64x16 frames
#   reach  cover, depth 30: a clean 16x2 frame gets a statistics burst
#          granted within the bound
# The burst beats and the ledger are checked to depth 30 in dma_beats_burst.
# The 256-word statistics block reaches W only past these depths; the job
# dma_beats_block counts statistics and record beats with a 2-word block.
[tasks]
count
data_y_nv12 data
data_y_p010 data
data_uv_nv12 data
data_uv_p010 data
reach

[options]
count: mode bmc
count: depth 30
data: mode bmc
data: depth 20
reach: mode cover
reach: depth 30

[engines]
count: abc bmc3
data: abc bmc3
reach: btor btormc

[script]
count: read_slang -D CHECK_WORDS -D CHECK_TAKEN --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
reach: read_slang -D REACH_STATS --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
data_y_nv12: read_slang -D WATCH_DATA -D WATCH_PLANE=0 -D WATCH_FORMAT=0 --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
data_y_p010: read_slang -D WATCH_DATA -D WATCH_PLANE=0 -D WATCH_FORMAT=1 --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
data_uv_nv12: read_slang -D WATCH_DATA -D WATCH_PLANE=1 -D WATCH_FORMAT=0 --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
data_uv_p010: read_slang -D WATCH_DATA -D WATCH_PLANE=1 -D WATCH_FORMAT=1 --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_tnr_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_inj_mask.sv klt_dma_pkg.sv klt_dma_intake.sv klt_dma_plane.sv klt_dma_stats.sv klt_dma_ledger.sv klt_dma_issue.sv klt_dma_write.sv klt_dma_record.sv klt_dma_slots.sv klt_dma_rows.sv klt_dma.sv dma_beats_formal.sv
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
