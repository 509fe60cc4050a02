// Host DMA unit
-f dv/formal/unv_queue_formal.f
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/dma/unv_dma_pkg.sv
rtl/dma/unv_dma_ar.sv
rtl/dma/unv_dma_rd_piece.sv
rtl/dma/unv_dma_rd_data.sv
rtl/dma/unv_dma_rd.sv
rtl/dma/unv_dma_land.sv
rtl/dma/unv_dma_rel.sv
rtl/dma/unv_dma_bresp.sv
rtl/dma/unv_dma_wbeat.sv
rtl/dma/unv_dma_wr_src.sv
rtl/dma/unv_dma_wr.sv
rtl/dma/unv_dma.sv
