// ASAP7 memory macro models for simulation and lint, read with -F
macros/fakeram7_256x256.sv
macros/fakeram7_64x256.sv
macros/fakeram7_2048x39.sv
macros/fakeram7_256x32.sv
macros/fakeram7_128x64.sv
macros/fakeregfile_128x64.sv
macros/fakeregfile_64x64.sv
macros/fakeregfile_32x46.sv
