rtl/prim/macro/fakeregfile_128x64.sv
rtl/prim/macro/fakeregfile_64x64.sv
rtl/prim/macro/fakeregfile_32x46.sv
rtl/prim/macro/fakeram7_128x64.sv
rtl/prim/macro/fakeram7_2048x39.sv
rtl/prim/macro/fakeram7_256x256.sv
rtl/prim/macro/fakeram7_256x32.sv
rtl/prim/macro/fakeram7_256x34.sv
rtl/prim/macro/fakeram7_64x21.sv
rtl/prim/macro/fakeram7_64x25.sv
rtl/prim/macro/fakeram7_64x256.sv
rtl/prim/macro/fakeram7_64x28.sv
