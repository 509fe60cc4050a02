// Package, RAM wrappers and interfaces for the queue unit proofs
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/common/unv_clear_stage.sv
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
