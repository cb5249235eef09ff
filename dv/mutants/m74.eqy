# The staging registers from reset, the share read request compared while valid. Its reset
# value lasts only until the first clock after reset, when the request is written again.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_cfg_stage_proof gold/rtl/mrg_pkg.sv gold/rtl/mrg_cfg_pkg.sv gold/rtl/mrg_cfg_stage.sv dv/mutants/mrg_cfg_stage_proof.sv
prep -top mrg_cfg_stage_proof
flatten
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_cfg_stage_proof rtl/mrg_pkg.sv rtl/mrg_cfg_pkg.sv rtl/mrg_cfg_stage.sv dv/mutants/mrg_cfg_stage_proof.sv
prep -top mrg_cfg_stage_proof
flatten
opt_clean

# Match the ports only, because the request register holds another value in reset
[match mrg_cfg_stage_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match /[a-z_]+_i/
gold-match /[a-z_]+_o/

# Prove every output as one partition
[collect mrg_cfg_stage_proof]
group /[a-z_]+_o/

# Signal correspondence merges the registers that are equal in both designs, and property
# directed reachability ties the request register to its valid flag
[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 1200
