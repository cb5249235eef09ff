rtl/mrg_pkg.sv
rtl/mrg_exec_amt.sv
dv/unit/tb_mrg_rng_pkg.sv
dv/unit/tb_mrg_exec_amt.sv
