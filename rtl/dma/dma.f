rtl/dma/klt_dma_plane.sv
rtl/dma/klt_dma.sv
