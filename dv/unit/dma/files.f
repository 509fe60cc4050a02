// Host DMA with its checker and testbench
-f rtl/unv_models.f
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_rd_if.sv
rtl/if/unv_seg_if.sv
rtl/if/unv_xdone_if.sv
rtl/if/unv_blkchk_if.sv
rtl/if/unv_bufwr_if.sv
rtl/if/unv_bufrd_if.sv
rtl/if/unv_hwr_if.sv
rtl/if/unv_event_if.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/dma/unv_dma_land.sv
rtl/dma/unv_dma_pkg.sv
rtl/dma/unv_dma_ar.sv
rtl/dma/unv_dma_rd_piece.sv
rtl/dma/unv_dma_rd_data.sv
rtl/dma/unv_dma_rd.sv
rtl/dma/unv_dma_rel.sv
rtl/dma/unv_dma_bresp.sv
rtl/dma/unv_dma_wbeat.sv
rtl/dma/unv_dma_wr_src.sv
rtl/dma/unv_dma_wr.sv
rtl/dma/unv_dma.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_dma_chk.sv
rtl/chk/unv_dma_bind.sv

// TESTBENCH
dv/unit/dma/tb_unv_dma.sv
