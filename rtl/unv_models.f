// Simulation models of the SRAM macros, never given to synthesis
rtl/ram/models/unv_fakeram_model.sv
rtl/ram/models/unv_fakeregfile_model.sv
rtl/ram/models/fakeram7_256x256.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram_256x128.sv
rtl/ram/models/fakeram_256x64.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_2048x39.sv
rtl/ram/models/fakeram_512x8.sv
rtl/ram/models/fakeregfile_128x64.sv
rtl/ram/models/fakeregfile_64x64.sv
rtl/ram/models/fakeregfile_32x46.sv
