[tasks]
bmc every_cycle
bmc_ci every_cycle
deep
cover
groups grouped
groups_cover grouped

[options]
# The _ci tasks are the same checks at a lower depth, which fits the processor time of CI.
# The full depths run in make formal-signoff.
every_cycle: mode bmc
bmc: depth 19
bmc_ci: depth 18
every_cycle: timeout 1800
deep: mode bmc
deep: depth 26
deep: timeout 3600
cover: mode cover
cover: depth 28
cover: timeout 1800
groups: mode bmc
groups: depth 26
groups: timeout 3600
groups_cover: mode cover
groups_cover: depth 28
groups_cover: timeout 1800

# Writing a VCD of this model takes minutes, so traces are kept as witness files only
vcd off

# Traffic may start in any cycle after the clear, and until it starts the design holds
# still, so a violation in an earlier cycle also shows in the last step of a run that
# starts later. The deep tasks solve only that step.
deep: skip 25
groups: skip 25

[engines]
smtbmc bitwuzla

# The design under proof is that of the exposure job with mrg_pos in place of mrg_expo,
# read without its own assertions. The bounded checks hold every security's enable
# clear, which leaves the share check and its headroom out of the model.
[script]
~grouped: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL -D MRG_FV_EXPO_SHARES mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_exec_amt.sv mrg_pos_ord.sv mrg_pos_rpt.sv mrg_pos.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo_dut.sv --top mrg_fv_expo_dut
grouped: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL -D MRG_FV_EXPO_SHARES -D MRG_FV_EXPO_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_leg.sv mrg_exec_amt.sv mrg_pos_ord.sv mrg_pos_rpt.sv mrg_pos.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo_dut.sv --top mrg_fv_expo_dut
every_cycle: read_slang -D MRG_FV_SHARE_UNCHECKED mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_share.sv --top mrg_fv_share
deep: read_slang -D MRG_FV_SHARE_UNCHECKED mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_share.sv --top mrg_fv_share
cover: read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_share.sv --top mrg_fv_share
groups: read_slang -D MRG_FV_SHARE_UNCHECKED -D MRG_FV_EXPO_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_share.sv --top mrg_fv_share
groups_cover: read_slang -D MRG_FV_EXPO_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_share.sv --top mrg_fv_share
prep -flatten -top mrg_fv_share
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
rtl/mrg_exec_amt.sv
rtl/mrg_pos_ord.sv
rtl/mrg_pos_rpt.sv
rtl/mrg_pos.sv
dv/formal/mrg_fv_pkg.sv
dv/formal/mrg_fv_oid_pkg.sv
dv/formal/mrg_fv_oid_probe.svh
dv/formal/mrg_fv_expo_dut.sv
dv/formal/mrg_fv_share.sv
