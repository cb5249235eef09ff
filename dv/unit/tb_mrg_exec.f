rtl/mrg_pkg.sv
rtl/mrg_exec_rx.sv
rtl/mrg_exec_merge.sv
rtl/mrg_exec_amt.sv
rtl/mrg_exec.sv
dv/unit/tb_mrg_rng_pkg.sv
dv/unit/tb_mrg_exec.sv
