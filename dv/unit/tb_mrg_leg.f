rtl/mrg_pkg.sv
rtl/mrg_oid_pkg.sv
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/asap7/fakeregfile_64x64.sv
rtl/lib/asap7/fakeregfile_32x46.sv
rtl/lib/mrg_ram_1r1w.sv
rtl/lib/mrg_ram_nr1w.sv
rtl/mrg_leg.sv
rtl/mrg_oid_table.sv
rtl/mrg_oid_pipe.sv
rtl/mrg_oid_commit.sv
rtl/mrg_oid.sv
dv/unit/tb_mrg_rng_pkg.sv
dv/unit/tb_mrg_oid_ref.sv
dv/unit/tb_mrg_leg.sv
