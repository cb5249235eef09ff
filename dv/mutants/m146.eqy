# The variance stage from reset, with the result compared while valid and the variance while
# defined. The value written for an undefined variance never reaches a band, because the band
# unit then takes the class maximum.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_vol_var_proof gold/rtl/mrg_pkg.sv gold/rtl/lib/mrg_recip_rom.sv gold/rtl/mrg_vol_var.sv dv/mutants/mrg_vol_var_proof.sv
prep -top mrg_vol_var_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_vol_var_proof rtl/mrg_pkg.sv rtl/lib/mrg_recip_rom.sv rtl/mrg_vol_var.sv dv/mutants/mrg_vol_var_proof.sv
prep -top mrg_vol_var_proof
flatten
memory_map
opt_clean

# Leave the last variance and its defined flag unmatched, because the variance register holds
# another value while not defined. Every other register is matched, so the multipliers lie
# between matched registers and are proved equal part by part.
[match mrg_vol_var_proof]
gold-nomatch u_var.res_variance_o
gold-nomatch u_var.res_defined_o
gold-nomatch res_variance
gold-nomatch res_defined

# Property directed reachability ties the unmatched variance to its defined flag
[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 1200
