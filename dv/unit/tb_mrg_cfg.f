rtl/mrg_pkg.sv
rtl/mrg_cfg_pkg.sv
rtl/mrg_cfg_stage.sv
rtl/mrg_cfg.sv
dv/unit/tb_mrg_rng_pkg.sv
dv/unit/tb_mrg_cfg.sv
