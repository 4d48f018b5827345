dv/asap7/fakeram7_2048x39.sv
dv/asap7/fakeram7_256x256.sv
dv/asap7/fakeram7_64x256.sv
dv/asap7/fakeregfile_128x64.sv
dv/asap7/fakeregfile_32x46.sv
dv/asap7/fakeregfile_64x64.sv
