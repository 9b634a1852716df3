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
