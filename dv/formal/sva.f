// Ordering, band and exposure checkers, read after the testbench's file list
dv/formal/mrg_sva_dec.sv
dv/formal/mrg_sva_band.sv
dv/formal/mrg_sva_expo.sv
dv/formal/mrg_sva_bind.sv
dv/formal/mrg_sva_stp.sv
dv/formal/mrg_sva_stp_bind.sv
