[tasks]
push: single
cover: single
cover4
groups: grouped plain
group_cover: grouped plain
group_prove: grouped lemmas

[options]
push: mode prove
push: depth 24
cover: mode cover
cover4: mode cover
cover: depth 50
cover4: depth 24
push: timeout 2700
cover: timeout 1200
cover4: timeout 1200
groups: mode bmc
groups: depth 29
groups: timeout 1800
group_cover: mode cover
group_cover: depth 34
group_cover: timeout 1200
group_prove: mode prove
group_prove: depth 8
group_prove: timeout 3600

# The bounded check with groups runs on ABC's bmc3, which took 285 s of process time
# to the same depth where Yices took 431 to 521 s.
[engines]
groups: abc bmc3
~groups: smtbmc yices

# The design is read without its own assertions, which these tools do not accept,
# and a shell module brings out the state that the properties read.
[script]
single: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_ram_1r1w.sv mrg_fifo.sv mrg_dec_egress.sv mrg_dec.sv mrg_fv_pkg.sv mrg_fv_dec_dut.sv --top mrg_fv_dec_dut
single: read_slang mrg_pkg.sv mrg_fv_pkg.sv mrg_fv_dec.sv --top mrg_fv_dec
cover4: read_slang -D MRG_FV_DEC_FOUR_LANES --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_ram_1r1w.sv mrg_fifo.sv mrg_dec_egress.sv mrg_dec.sv mrg_fv_pkg.sv mrg_fv_dec_dut.sv --top mrg_fv_dec_dut
cover4: read_slang -D MRG_FV_DEC_FOUR_LANES mrg_pkg.sv mrg_fv_pkg.sv mrg_fv_dec.sv --top mrg_fv_dec
grouped: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_ram_1r1w.sv mrg_fifo.sv mrg_dec_egress.sv mrg_dec.sv mrg_fv_pkg.sv mrg_fv_dec_group_dut.sv --top mrg_fv_dec_group_dut
plain: read_slang mrg_pkg.sv mrg_fv_pkg.sv mrg_fv_dec_group.sv --top mrg_fv_dec_group
lemmas: read_slang -D MRG_FV_DEC_LEMMAS mrg_pkg.sv mrg_fv_pkg.sv mrg_fv_dec_group.sv --top mrg_fv_dec_group
single: prep -flatten -top mrg_fv_dec
cover4: prep -flatten -top mrg_fv_dec
grouped: prep -flatten -top mrg_fv_dec_group
memory_map
opt -keepdc -fast

[files]
rtl/mrg_pkg.sv
rtl/lib/mrg_ram_1r1w.sv
rtl/lib/mrg_fifo.sv
rtl/mrg_dec_egress.sv
rtl/mrg_dec.sv
dv/formal/mrg_fv_pkg.sv
dv/formal/mrg_fv_dec_dut.sv
dv/formal/mrg_fv_dec.sv
dv/formal/mrg_fv_dec_group_dut.sv
dv/formal/mrg_fv_dec_group.sv
