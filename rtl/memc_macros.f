rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
