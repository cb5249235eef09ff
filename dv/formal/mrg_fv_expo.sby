[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_2r1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_exec_amt.sv mrg_expo_mul.sv mrg_expo_ord.sv mrg_expo_rpt.sv mrg_expo.sv mrg_fv_pkg.sv mrg_fv_expo_dut.sv --top mrg_fv_expo_dut
read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
prep -flatten -top mrg_fv_expo
memory_map
setundef -zero
opt -fast

[files]
rtl/mrg_pkg.sv
rtl/mrg_oid_pkg.sv
rtl/lib/mrg_ram_1r1w.sv
rtl/lib/mrg_ram_2r1w.sv
rtl/mrg_oid_table.sv
rtl/mrg_oid_pipe.sv
rtl/mrg_oid_commit.sv
rtl/mrg_oid.sv
rtl/mrg_exec_amt.sv
rtl/mrg_expo_mul.sv
rtl/mrg_expo_ord.sv
rtl/mrg_expo_rpt.sv
rtl/mrg_expo.sv
dv/formal/mrg_fv_pkg.sv
dv/formal/mrg_fv_expo_dut.sv
dv/formal/mrg_fv_expo.sv
