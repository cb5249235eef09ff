# The plan unit with two instruments. Where the rounded collar equals the minimum width, both
# selects give the same edges, because the edges at the minimum were formed from the same price
# and minimum two stages earlier.

[gold]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_luld_proof gold/rtl/mrg_pkg.sv gold/rtl/lib/mrg_ram_1r1w.sv gold/rtl/mrg_luld.sv dv/mutants/mrg_luld_proof.sv
prep -top mrg_luld_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_luld_proof rtl/mrg_pkg.sv rtl/lib/mrg_ram_1r1w.sv rtl/mrg_luld.sv dv/mutants/mrg_luld_proof.sv
prep -top mrg_luld_proof
flatten
memory_map
opt_clean

# Leave the price, the minimum and the edges at the minimum unmatched from U + 3, so that the
# partition of the select holds the stages in which they were formed
[match mrg_luld_proof]
gold-nomatch /u_luld\.(price|minimum|low_at_minimum|high_at_minimum)[34]_q/
gold-nomatch /u_luld\.(collar_wins|low_edge|high_edge|low_at_collar|high_at_collar|entry)$/

# Property directed reachability ties the unmatched stages to the matched price and minimum
[strategy pdr]
use sby
engine abc pdr
depth 20
timeout 600
