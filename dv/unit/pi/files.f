// FTL streams and PI checks with the checker
-f rtl/unv_models.f
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_egr_if.sv
rtl/if/unv_ing_if.sv
rtl/if/unv_blkchk_if.sv
rtl/if/unv_bufwr_if.sv
rtl/if/unv_bufrd_if.sv
rtl/if/unv_chunk_if.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/pi/unv_pi_crc.sv
rtl/pi/unv_pi_egr.sv
rtl/pi/unv_pi_land.sv
rtl/pi/unv_pi_ing.sv
rtl/pi/unv_pi.sv
rtl/chk/unv_ram_chk.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_pi_chk.sv
rtl/chk/unv_pi_bind.sv

// TESTBENCH
dv/unit/pi/tb_unv_pi.sv
