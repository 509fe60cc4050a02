// PACKAGES
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/cmd/unv_cmd_pkg.sv
rtl/dma/unv_dma_pkg.sv

// INTERFACES
rtl/if/unv_bufrd_if.sv
rtl/if/unv_bufwin_if.sv
rtl/if/unv_blkchk_if.sv
rtl/if/unv_bufwr_if.sv
rtl/if/unv_chunk_if.sv
rtl/if/unv_cplreq_if.sv
rtl/if/unv_errlog_if.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_db_if.sv
rtl/if/unv_egr_if.sv
rtl/if/unv_event_if.sv
rtl/if/unv_fwcfg_if.sv
rtl/if/unv_fwcpl_if.sv
rtl/if/unv_fwxfer_if.sv
rtl/if/unv_grant_if.sv
rtl/if/unv_hwr_if.sv
rtl/if/unv_ing_if.sv
rtl/if/unv_irqev_if.sv
rtl/if/unv_mbox_if.sv
rtl/if/unv_msix_if.sv
rtl/if/unv_qbase_if.sv
rtl/if/unv_qcfg_if.sv
rtl/if/unv_qstate_if.sv
rtl/if/unv_rd_if.sv
rtl/if/unv_seg_if.sv
rtl/if/unv_sqe_if.sv
rtl/if/unv_xdone_if.sv
rtl/if/unv_xreq_if.sv

// RAM WRAPPERS
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv

// UNITS
rtl/regs/unv_regs_ctrl.sv
rtl/regs/unv_regs.sv
rtl/doorbell/unv_doorbell.sv
rtl/arb/unv_arb.sv
rtl/fetch/unv_fetch_land.sv
rtl/fetch/unv_fetch.sv
rtl/cmd/unv_cmd.sv
rtl/cmd/unv_cmd_data.sv
rtl/cmd/unv_cmd_pause.sv
rtl/cmd/unv_cmd_free.sv
rtl/cmd/unv_cmd_fields.sv
rtl/cmd/unv_cmd_pair.sv
rtl/cmd/unv_cmd_abort.sv
rtl/cmd/unv_cmd_lock.sv
rtl/cmd/unv_cmd_wait.sv
rtl/cmd/unv_cmd_errlog.sv
rtl/cmd/unv_cmd_issue.sv
rtl/cmd/unv_cmd_range.sv
rtl/cmd/unv_cmd_decode.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/cmd/unv_cmd_gate.sv
rtl/cmd/unv_cmd_xreq.sv
rtl/cmd/unv_cmd_runit.sv
rtl/cmd/unv_cmd_wunit.sv
rtl/cmd/unv_cmd_order.sv
rtl/xlat/unv_xlat_dispatch.sv
rtl/xlat/unv_xlat_list.sv
rtl/xlat/unv_xlat.sv
rtl/xlat/unv_xlat_gen.sv
rtl/xlat/unv_xlat_walk.sv
rtl/xlat/unv_xlat_desc.sv
rtl/xlat/unv_xlat_sgl.sv
rtl/dma/unv_dma.sv
rtl/dma/unv_dma_land.sv
rtl/dma/unv_dma_ar.sv
rtl/dma/unv_dma_rd_piece.sv
rtl/dma/unv_dma_rd_data.sv
rtl/dma/unv_dma_rd.sv
rtl/dma/unv_dma_rel.sv
rtl/dma/unv_dma_bresp.sv
rtl/dma/unv_dma_wbeat.sv
rtl/dma/unv_dma_wr_src.sv
rtl/dma/unv_dma_wr.sv
rtl/buf/unv_buf.sv
rtl/buf/unv_buf_alloc.sv
rtl/buf/unv_buf_bank.sv
rtl/buf/unv_buf_reqq.sv
rtl/buf/unv_buf_order.sv
rtl/buf/unv_buf_done.sv
rtl/buf/unv_buf_land_done.sv
rtl/pi/unv_pi.sv
rtl/pi/unv_pi_crc.sv
rtl/pi/unv_pi_egr.sv
rtl/pi/unv_pi_land.sv
rtl/pi/unv_pi_ing.sv
rtl/cpl/unv_cpl_select.sv
rtl/cpl/unv_cpl_credit.sv
rtl/cpl/unv_cpl_wait.sv
rtl/cpl/unv_cpl_write.sv
rtl/cpl/unv_cpl.sv
rtl/irq/unv_irq.sv
rtl/fw/unv_fw.sv
rtl/fw/unv_fw_evtq.sv
rtl/fw/unv_fw_mbox.sv
rtl/fw/unv_fw_qcfg.sv
rtl/fw/unv_fw_bus.sv
rtl/fw/unv_fw_events.sv
rtl/fw/unv_fw_errlog.sv

// TOP
rtl/top/unv_top.sv
