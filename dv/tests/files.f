// DESIGN
-f rtl/unv_full.f
-f rtl/unv_chk.f

// TESTBENCH
+incdir+dv/tb
+incdir+dv/tests
dv/tb/unv_tb_pkg.sv
dv/tb/unv_tb_data_pkg.sv
dv/tb/unv_tb_host_mem.sv
dv/tb/unv_tb_ftl.sv
dv/tb/unv_tb_bar0.sv
dv/tb/unv_tb_fw.sv
dv/tb/tb_top.sv
