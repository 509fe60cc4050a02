// Completion unit with its RAM wrappers and checkers
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_qstate_if.sv
rtl/if/unv_qbase_if.sv
rtl/if/unv_cplreq_if.sv
rtl/if/unv_hwr_if.sv
rtl/if/unv_irqev_if.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/cpl/unv_cpl_select.sv
rtl/cpl/unv_cpl_credit.sv
rtl/cpl/unv_cpl_wait.sv
rtl/cpl/unv_cpl_write.sv
rtl/cpl/unv_cpl.sv
rtl/chk/unv_ram_chk.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_cpl_chk.sv
rtl/chk/unv_cpl_wait_chk.sv
rtl/chk/unv_cpl_write_chk.sv
rtl/chk/unv_cpl_bind.sv
rtl/chk/unv_cpl_wait_bind.sv
rtl/chk/unv_cpl_write_bind.sv

// TESTBENCH
dv/unit/cpl/tb_unv_cpl.sv
