+incdir+dv/gates
dv/gates/fakeram7_256x32.sv
dv/gates/fakeregfile_128x64.sv
