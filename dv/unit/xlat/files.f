// PRP and SGL walkers with their checker and testbench
-f rtl/unv_models.f
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/common/unv_clear_stage.sv
rtl/common/unv_fifo.sv
rtl/if/unv_ctrl_if.sv
rtl/if/unv_xreq_if.sv
rtl/if/unv_seg_if.sv
rtl/if/unv_rd_if.sv
rtl/xlat/unv_xlat_walk.sv
rtl/xlat/unv_xlat_desc.sv
rtl/xlat/unv_xlat_sgl.sv
rtl/xlat/unv_xlat_gen.sv
rtl/xlat/unv_xlat_dispatch.sv
rtl/xlat/unv_xlat_list.sv
rtl/xlat/unv_xlat.sv
rtl/chk/unv_fifo_chk.sv
rtl/chk/unv_xlat_chk.sv
rtl/chk/unv_xlat_desc_chk.sv
rtl/chk/unv_xlat_walk_chk.sv
rtl/chk/unv_xlat_bind.sv

// TESTBENCH
+incdir+dv/unit/xlat
dv/unit/xlat/tb_unv_xlat.sv
dv/unit/xlat/tb_unv_xlat_sgl.sv
