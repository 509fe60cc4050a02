// RAM wrappers with their macro models and checker
-f rtl/unv_models.f
rtl/ram/unv_ram_pkg.sv
rtl/ram/unv_ram_sp_macro.sv
rtl/ram/unv_ram_1r1w_macro.sv
rtl/ram/unv_ram_sp.sv
rtl/ram/unv_ram_1r1w.sv
rtl/chk/unv_ram_chk.sv

// TESTBENCH
dv/unit/ram/unv_ram_sp_harness.sv
dv/unit/ram/unv_ram_1r1w_harness.sv
dv/unit/ram/unv_ram_tb.sv
