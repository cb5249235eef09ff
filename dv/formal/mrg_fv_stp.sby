[tasks]
level_prove level cold
level_bmc level cold
level_cover level cold yices
level_warm level warm
level_warm_cover level warm yices
bmc table single
cover table single
groups table grouped
groups_ci table grouped
groups_cover table grouped

[options]
level_prove: mode prove
level_prove: depth 20
level_prove: timeout 1800
level_bmc: mode bmc
level_bmc: depth 20
level_bmc: timeout 1200
level_cover: mode cover
level_cover: depth 24
level_cover: timeout 1200
level_warm: mode bmc
level_warm: depth 15
level_warm: timeout 1200
level_warm_cover: mode cover
level_warm_cover: depth 15
level_warm_cover: timeout 1200
bmc: mode bmc
bmc: depth 22
bmc: timeout 1800
cover: mode cover
cover: depth 26
cover: timeout 1800
groups: mode bmc
groups: depth 22
groups: timeout 2700
groups_ci: mode bmc
groups_ci: depth 20
groups_ci: timeout 1800
groups_cover: mode cover
groups_cover: depth 26
groups_cover: timeout 1800

# Writing a VCD of the table model takes minutes, so its traces are kept as witness files
table: vcd off

# Yices reaches the level covers in a quarter of the time that Bitwuzla takes, and Bitwuzla
# checks the level bound in a fraction of the time of Yices
[engines]
yices: smtbmc yices
~yices: smtbmc bitwuzla

# The design is read without its own assertions, which these tools do not accept, and a
# shell module brings out the state that the properties read. The level tasks take the
# self-trade unit alone. The warm tasks start it from any consistent table, through a RAM
# model that skips the clear.
[script]
cold: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL -D MRG_FV_STP_UNIT mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_stp_ord.sv mrg_stp_rpt.sv mrg_stp.sv mrg_fv_stp_pkg.sv mrg_fv_stp_dut.sv --top mrg_fv_stp_dut
cold: read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_stp_pkg.sv mrg_fv_stp_level.sv --top mrg_fv_stp_level
warm: read_slang --ignore-assertions -D SYNTHESIS -D MRG_FV_STP_UNIT mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_stp_ram.sv mrg_stp_ord.sv mrg_stp_rpt.sv mrg_stp.sv mrg_fv_stp_pkg.sv mrg_fv_stp_dut.sv --top mrg_fv_stp_dut
warm: read_slang -D MRG_FV_STP_WARM mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_stp_pkg.sv mrg_fv_stp_level.sv --top mrg_fv_stp_level
level: prep -flatten -top mrg_fv_stp_level
table: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_leg.sv mrg_stp_ord.sv mrg_stp_rpt.sv mrg_stp.sv mrg_fv_stp_pkg.sv mrg_fv_stp_dut.sv --top mrg_fv_stp_dut
single: read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_stp_pkg.sv mrg_fv_stp.sv --top mrg_fv_stp
grouped: read_slang -D MRG_FV_STP_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_stp_pkg.sv mrg_fv_stp.sv --top mrg_fv_stp
table: prep -flatten -top mrg_fv_stp
memory_map
setundef -zero
opt -fast

[files]
rtl/mrg_pkg.sv
rtl/mrg_oid_pkg.sv
rtl/lib/mrg_ram_1r1w.sv
rtl/lib/mrg_ram_nr1w.sv
rtl/mrg_oid_table.sv
rtl/mrg_oid_pipe.sv
rtl/mrg_oid_commit.sv
rtl/mrg_oid.sv
rtl/mrg_leg.sv
rtl/mrg_stp_ord.sv
rtl/mrg_stp_rpt.sv
rtl/mrg_stp.sv
dv/formal/mrg_fv_stp_pkg.sv
dv/formal/mrg_fv_stp_dut.sv
dv/formal/mrg_fv_stp_level.sv
dv/formal/mrg_fv_stp_ram.sv
dv/formal/mrg_fv_stp.sv
