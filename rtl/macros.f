// Simulation models of the PDK register files
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/asap7/fakeregfile_64x64.sv
rtl/lib/asap7/fakeregfile_32x46.sv
