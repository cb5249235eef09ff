[tasks]
push
cover
cover4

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

[engines]
smtbmc yices

# The design is read without its own assertions, which these tools do not accept,
# and a shell module brings out the state that the properties read.
[script]
~cover4: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_ram_1r1w.sv mrg_fifo.sv mrg_dec_egress.sv mrg_dec.sv mrg_fv_pkg.sv mrg_fv_dec_dut.sv --top mrg_fv_dec_dut
~cover4: read_slang mrg_pkg.sv mrg_fv_pkg.sv mrg_fv_dec.sv --top mrg_fv_dec
cover4: read_slang -D MRG_FV_DEC_FOUR_LANES --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_ram_1r1w.sv mrg_fifo.sv mrg_dec_egress.sv mrg_dec.sv mrg_fv_pkg.sv mrg_fv_dec_dut.sv --top mrg_fv_dec_dut
cover4: read_slang -D MRG_FV_DEC_FOUR_LANES mrg_pkg.sv mrg_fv_pkg.sv mrg_fv_dec.sv --top mrg_fv_dec
prep -flatten -top mrg_fv_dec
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
