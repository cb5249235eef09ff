# The report stream of the level table from reset, with every address and row compared while
# its enable is set. The forwarding match takes its reset value only in the first cycle after
# reset, and the row it forms then is not written, because no removal was read in that cycle.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_stp_rpt_proof gold/rtl/mrg_pkg.sv gold/rtl/mrg_stp_rpt.sv dv/mutants/mrg_stp_rpt_proof.sv
prep -top mrg_stp_rpt_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_stp_rpt_proof rtl/mrg_pkg.sv rtl/mrg_stp_rpt.sv dv/mutants/mrg_stp_rpt_proof.sv
prep -top mrg_stp_rpt_proof
flatten
memory_map
opt_clean

# Match the ports only, because the row registers hold other values while not written
[match mrg_stp_rpt_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match /[a-z_]+_i/
gold-match /[a-z_]+_o/

[collect mrg_stp_rpt_proof]
group /[a-z_]+_o/

# Signal correspondence merges the registers that are equal in both designs, and property
# directed reachability ties the row registers to their valid flags
[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 1200
