models/fakeram7_2048x39.sv
models/fakeram7_256x32.sv
models/fakeram_256x64.sv
models/fakeram_512x8.sv
models/fakeregfile_128x64.sv
models/fakeregfile_64x64.sv
