// BAR0 registers with the doorbell and interrupt units behind them
-f rtl/unv_models.f
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/common/unv_clear_stage.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_db_if.sv
rtl/if/unv_msix_if.sv
rtl/if/unv_qcfg_if.sv
rtl/if/unv_qstate_if.sv
rtl/if/unv_qbase_if.sv
rtl/if/unv_event_if.sv
rtl/if/unv_fwcfg_if.sv
rtl/if/unv_irqev_if.sv
rtl/if/unv_hwr_if.sv
rtl/regs/unv_regs_ctrl.sv
rtl/regs/unv_regs.sv
rtl/doorbell/unv_doorbell.sv
rtl/irq/unv_irq.sv

// CHECKERS
rtl/chk/unv_ram_chk.sv
rtl/chk/unv_regs_chk.sv
rtl/chk/unv_regs_bind.sv
rtl/chk/unv_doorbell_chk.sv
rtl/chk/unv_doorbell_bind.sv
rtl/chk/unv_irq_chk.sv
rtl/chk/unv_irq_bind.sv

// TESTBENCH
dv/unit/regs/unv_regs_tb.sv
dv/unit/regs/unv_regs_tb_stride.sv
dv/unit/regs/unv_regs_tb_nowrr.sv
