// PACKAGES OF THE DESIGN
rtl/pkg/unv_pkg.sv
rtl/ram/unv_ram_pkg.sv
rtl/cmd/unv_cmd_pkg.sv
rtl/dma/unv_dma_pkg.sv

// SRAM MACRO MODELS
-f rtl/unv_models.f

// TESTBENCH
+define+UNV_GATES
+incdir+dv/tb
+incdir+dv/tests
dv/tb/unv_tb_pkg.sv
dv/tb/unv_tb_data_pkg.sv
dv/tb/unv_tb_host_mem.sv
dv/tb/unv_tb_ftl.sv
dv/tb/unv_tb_bar0.sv
dv/tb/unv_tb_fw.sv
dv/tb/tb_top.sv
