// Completion, interrupt and host DMA units
-f dv/formal/unv_queue_formal.f
rtl/cpl/unv_cpl_credit.sv
rtl/cpl/unv_cpl_wait.sv
rtl/cpl/unv_cpl_write.sv
rtl/cpl/unv_cpl.sv
rtl/irq/unv_irq.sv
rtl/common/unv_fifo.sv
rtl/dma/unv_dma_pkg.sv
rtl/dma/unv_dma_ar.sv
rtl/dma/unv_dma_rd.sv
rtl/dma/unv_dma_land.sv
rtl/dma/unv_dma_rel.sv
rtl/dma/unv_dma_bresp.sv
rtl/dma/unv_dma_wbeat.sv
rtl/dma/unv_dma_wr.sv
rtl/dma/unv_dma.sv
