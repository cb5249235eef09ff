# The reference tables from reset with two instruments, the class compared in the cycle after a
# class read. The forward flag keeps its reset value only until the first clock after reset,
# which writes it again.

[gold]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_ref_proof gold/rtl/mrg_pkg.sv gold/rtl/lib/mrg_ram_1r1w.sv gold/rtl/mrg_ref.sv dv/mutants/mrg_ref_proof.sv
prep -top mrg_ref_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_ref_proof rtl/mrg_pkg.sv rtl/lib/mrg_ram_1r1w.sv rtl/mrg_ref.sv dv/mutants/mrg_ref_proof.sv
prep -top mrg_ref_proof
flatten
memory_map
opt_clean

# Match the ports only, because the forward flag holds another value in reset
[match mrg_ref_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match /[a-z_]+_i/
gold-match /[a-z_]+_o/

# Prove every output as one partition
[collect mrg_ref_proof]
group /[a-z_]+_o/

# Signal correspondence merges the tables and registers that are equal in both designs, and
# property directed reachability ties the forward flag to the first clock after reset
[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 1200
