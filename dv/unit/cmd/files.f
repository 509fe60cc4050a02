// Command unit with its checker and smoke testbench
-f rtl/unv_models.f
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_fwcfg_if.sv
rtl/if/unv_qstate_if.sv
rtl/if/unv_sqe_if.sv
rtl/if/unv_mbox_if.sv
rtl/if/unv_fwcpl_if.sv
rtl/if/unv_fwxfer_if.sv
rtl/if/unv_xreq_if.sv
rtl/if/unv_xdone_if.sv
rtl/if/unv_chunk_if.sv
rtl/if/unv_egr_if.sv
rtl/if/unv_ing_if.sv
rtl/if/unv_cplreq_if.sv
rtl/if/unv_errlog_if.sv
rtl/cmd/unv_cmd_pkg.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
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
rtl/cmd/unv_cmd_xreq.sv
rtl/cmd/unv_cmd_runit.sv
rtl/cmd/unv_cmd_wunit.sv
rtl/cmd/unv_cmd_order.sv
rtl/cmd/unv_cmd_data.sv
rtl/cmd/unv_cmd_pause.sv
rtl/cmd/unv_cmd_gate.sv
rtl/cmd/unv_cmd.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_cmd_chk.sv
rtl/chk/unv_cmd_lock_chk.sv
rtl/chk/unv_cmd_abort_chk.sv
rtl/chk/unv_cmd_issue_chk.sv
rtl/chk/unv_cmd_wait_chk.sv
rtl/chk/unv_cmd_pair_chk.sv
rtl/chk/unv_cmd_order_chk.sv
rtl/chk/unv_cmd_xreq_chk.sv
rtl/chk/unv_cmd_bind.sv
rtl/chk/unv_cmd_fused_bind.sv

// TESTBENCH
dv/unit/cmd/tb_unv_cmd.sv
dv/unit/cmd/tb_unv_cmd_lock.sv
dv/unit/cmd/tb_unv_cmd_abort.sv
dv/unit/cmd/tb_unv_cmd_park.sv
dv/unit/cmd/tb_unv_cmd_pair.sv
dv/unit/cmd/tb_unv_cmd_range.sv
dv/unit/cmd/tb_unv_cmd_pause.sv
