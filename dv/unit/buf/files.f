// Staging buffer with its checker
-f rtl/unv_models.f
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_fwcfg_if.sv
rtl/if/unv_bufwr_if.sv
rtl/if/unv_bufrd_if.sv
rtl/if/unv_bufwin_if.sv
rtl/if/unv_chunk_if.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/buf/unv_buf_bank.sv
rtl/buf/unv_buf_reqq.sv
rtl/buf/unv_buf_order.sv
rtl/buf/unv_buf_done.sv
rtl/buf/unv_buf_land_done.sv
rtl/buf/unv_buf_alloc.sv
rtl/buf/unv_buf.sv
rtl/chk/unv_ram_chk.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_buf_chk.sv
rtl/chk/unv_buf_reqq_chk.sv
rtl/chk/unv_buf_bind.sv

// TESTBENCH
dv/unit/buf/tb_unv_buf.sv
