fakeram7_2048x39.sv
fakeregfile_128x64.sv
