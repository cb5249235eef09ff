rtl/mrg_pkg.sv
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/asap7/fakeregfile_64x64.sv
rtl/lib/asap7/fakeregfile_32x46.sv
rtl/lib/mrg_ram_1r1w.sv
rtl/lib/mrg_ram_nr1w.sv
rtl/mrg_stp_ord.sv
rtl/mrg_stp_rpt.sv
rtl/mrg_stp.sv
dv/unit/tb_mrg_rng_pkg.sv
dv/unit/tb_mrg_stp.sv
