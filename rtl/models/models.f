rtl/models/fakeregfile_128x64.sv
rtl/models/fakeram7_256x256.sv
