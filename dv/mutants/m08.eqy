# The decision unit from reset with one lane and with four, both with short records, each
# record compared while its valid flag is set and the pad line compared in place of the egress.
# The age default reaches only queue slots past the count.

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

# Signal correspondence by induction over 12 frames leaves property directed reachability 482
# of the four-lane unit's 1,609 registers, where one frame leaves 1,278, and pdr then takes
# seconds instead of two minutes. The one-lane unit carries short records as well, because with
# the full records the same strategy spent ten minutes on its 8,135 registers.
[strategy pdr]
use sby
engine abc scorr -F 12; orpos; pdr
depth 20
timeout 600
