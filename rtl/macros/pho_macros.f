rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
