// Bound checkers, for simulation and lint only
rtl/chk/unv_arb_chk.sv
rtl/chk/unv_buf_chk.sv
rtl/chk/unv_buf_reqq_chk.sv
rtl/chk/unv_cmd_chk.sv
rtl/chk/unv_cmd_lock_chk.sv
rtl/chk/unv_cmd_abort_chk.sv
rtl/chk/unv_cmd_issue_chk.sv
rtl/chk/unv_cmd_wait_chk.sv
rtl/chk/unv_cmd_pair_chk.sv
rtl/chk/unv_cmd_order_chk.sv
rtl/chk/unv_cmd_xreq_chk.sv
rtl/chk/unv_cpl_chk.sv
rtl/chk/unv_cpl_wait_chk.sv
rtl/chk/unv_cpl_write_chk.sv
rtl/chk/unv_dma_chk.sv
rtl/chk/unv_doorbell_chk.sv
rtl/chk/unv_fetch_chk.sv
rtl/chk/unv_fetch_land_chk.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_fw_chk.sv
rtl/chk/unv_handoff_chk.sv
rtl/chk/unv_irq_chk.sv
rtl/chk/unv_landed_chk.sv
rtl/chk/unv_pi_chk.sv
rtl/chk/unv_ram_chk.sv
rtl/chk/unv_regs_chk.sv
rtl/chk/unv_top_props_chk.sv
rtl/chk/unv_top_pause_chk.sv
rtl/chk/unv_xlat_chk.sv
rtl/chk/unv_xlat_desc_chk.sv
rtl/chk/unv_xlat_walk_chk.sv
rtl/chk/unv_arb_bind.sv
rtl/chk/unv_buf_bind.sv
rtl/chk/unv_cmd_bind.sv
rtl/chk/unv_cmd_fused_bind.sv
rtl/chk/unv_cpl_bind.sv
rtl/chk/unv_cpl_wait_bind.sv
rtl/chk/unv_cpl_write_bind.sv
rtl/chk/unv_dma_bind.sv
rtl/chk/unv_doorbell_bind.sv
rtl/chk/unv_fetch_bind.sv
rtl/chk/unv_fetch_land_bind.sv
rtl/chk/unv_fw_bind.sv
rtl/chk/unv_handoff_bind.sv
rtl/chk/unv_irq_bind.sv
rtl/chk/unv_landed_bind.sv
rtl/chk/unv_pi_bind.sv
rtl/chk/unv_regs_bind.sv
rtl/chk/unv_top_props_bind.sv
rtl/chk/unv_top_pause_bind.sv
rtl/chk/unv_xlat_bind.sv
