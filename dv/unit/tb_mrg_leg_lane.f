rtl/mrg_pkg.sv
rtl/mrg_leg_lane.sv
dv/unit/tb_mrg_rng_pkg.sv
dv/unit/tb_mrg_leg_lane.sv
