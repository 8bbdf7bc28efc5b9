rtl/mem/fakeram7_128x64.sv
rtl/mem/fakeram7_2048x39.sv
rtl/mem/fakeram7_256x256.sv
rtl/mem/fakeram7_256x32.sv
rtl/mem/fakeram7_64x256.sv
rtl/mem/fakeregfile_128x64.sv
rtl/mem/fakeregfile_32x46.sv
rtl/mem/fakeregfile_64x64.sv
