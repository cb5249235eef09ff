# The order stream of the level table from reset, with the bank and slot of each leg compared
# while the leg holds a reference. The default reaches only legs 1 to 3 of a unit that is not a
# group, and such a leg never holds one.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_stp_ord_proof gold/rtl/mrg_pkg.sv gold/rtl/mrg_stp_ord.sv dv/mutants/mrg_stp_ord_proof.sv
prep -top mrg_stp_ord_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_stp_ord_proof rtl/mrg_pkg.sv rtl/mrg_stp_ord.sv dv/mutants/mrg_stp_ord_proof.sv
prep -top mrg_stp_ord_proof
flatten
memory_map
opt_clean

# Match the ports only, because the decision registers hold another bank and slot for legs
# that hold no reference
[match mrg_stp_ord_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match /[a-z_]+_i/
gold-match /[a-z_]+_o/

[collect mrg_stp_ord_proof]
group /[a-z_]+_o/

# Signal correspondence merges the registers that are equal in both designs, and property
# directed reachability ties the leg flags of each stage to the group flag beside them
[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 1200
