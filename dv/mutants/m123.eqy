# The configuration registers. An address at the snapshot limit is answered with SLVERR,
# whether it decodes as a read-only register or as no register. The job has some 6,200
# partitions, nearly all of them small.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_cfg gold/rtl/mrg_pkg.sv gold/rtl/mrg_cfg_pkg.sv gold/rtl/mrg_cfg_stage.sv gold/rtl/mrg_cfg.sv
prep -top mrg_cfg
flatten
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_cfg rtl/mrg_pkg.sv rtl/mrg_cfg_pkg.sv rtl/mrg_cfg_stage.sv rtl/mrg_cfg.sv
prep -top mrg_cfg
flatten
opt_clean

[strategy sat]
use sat
depth 10
