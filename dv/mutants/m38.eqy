# The decision unit from reset with one lane and with four, each record compared while its valid
# flag is set and the pad line compared in place of the egress. The lane default reaches only
# queue slots past the count.

[gold]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_dec_proof gold/rtl/mrg_pkg.sv gold/rtl/lib/mrg_fifo.sv gold/rtl/lib/mrg_ram_1r1w.sv gold/rtl/mrg_dec_egress.sv gold/rtl/mrg_dec.sv dv/mutants/mrg_dec_proof.sv
prep -top mrg_dec_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_dec_proof rtl/mrg_pkg.sv rtl/lib/mrg_fifo.sv rtl/lib/mrg_ram_1r1w.sv rtl/mrg_dec_egress.sv rtl/mrg_dec.sv dv/mutants/mrg_dec_proof.sv
prep -top mrg_dec_proof
flatten
memory_map
opt_clean

[match mrg_dec_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match /[a-z]+_reason_i/
gold-match /(narrow|wide)_[a-z_]+_i/
gold-match narrow_o
gold-match wide_o

# Prove each unit's result as one partition
[collect mrg_dec_proof]
group narrow_o
group wide_o

# Signal correspondence merges the registers that are equal in both designs, and property
# directed reachability finds the invariant that ties the queue slots to the count. The
# proof took 934 s in a CI run on eight busy cores, so its limit is twice the earlier 1,200 s.
[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 2400
