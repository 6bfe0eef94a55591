// top: swr_top
rtl/swr_pkg.sv
rtl/macros/swr_fakeram_core.sv
rtl/macros/swr_fakeregfile_core.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/swr_reset_sync.sv
rtl/swr_ram_1r1w.sv
rtl/swr_ram_sp.sv
