dv/macros/fakeregfile_32x46.sv
dv/macros/fakeram7_256x32.sv
