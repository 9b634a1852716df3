# DMA beat conservation at 64-pixel lines with 8-word plane FIFOs and
# 4-entry burst queues. Both tasks are bounded proofs:
#   count  depth 30: words pushed into each FIFO equal words sent on W,
#          dropped for aborted frames and still held; every loaded W beat
#          is sent exactly once
#   data   depth 20: with every beat numbered, a chosen word of a chosen
#          plane leaves on W unchanged and in its place, so no word is
#          lost, duplicated or reordered
[tasks]
count
data

[options]
mode bmc
count: depth 30
data: depth 20

[engines]
smtbmc bitwuzla

[script]
count: read_slang --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_dma_plane.sv klt_dma.sv dma_beats_formal.sv
data: read_slang -D WATCH_DATA --top dma_beats_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_frame_if.sv klt_fault_if.sv klt_desc_if.sv klt_stats_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_fifo.sv klt_skid.sv klt_crc32.sv klt_dma_plane.sv klt_dma.sv dma_beats_formal.sv
prep -top dma_beats_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_stats_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/klt_fifo.sv
rtl/common/klt_skid.sv
rtl/common/klt_crc32.sv
rtl/dma/klt_dma_plane.sv
rtl/dma/klt_dma.sv
formal/dma_beats_formal.sv
