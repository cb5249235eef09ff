[tasks]
bmc quiescent
bmc_ci quiescent
invariants
cover
prove
lifecycle
lifecycle_cover
groups grouped group_quiescent
groups_ci grouped group_quiescent
groups_invariants grouped
groups_cover grouped

[options]
# The _ci tasks are the same checks at a lower depth, which fits the processor time of CI.
# The full depths run in make formal-signoff.
quiescent: mode bmc
bmc: depth 26
bmc_ci: depth 24
cover: mode cover
cover: depth 26
prove: mode prove
prove: depth 12
quiescent: timeout 2700
invariants: mode bmc
invariants: depth 12
invariants: timeout 1800
cover: timeout 1200
prove: timeout 3600
lifecycle: mode bmc
lifecycle: depth 30
lifecycle: skip 29
lifecycle_cover: mode cover
lifecycle_cover: depth 30
lifecycle_cover: skip 28
lifecycle: timeout 2700
lifecycle_cover: timeout 1800
group_quiescent: mode bmc
groups: depth 24
groups_ci: depth 18
group_quiescent: timeout 2700
groups_invariants: mode bmc
groups_invariants: depth 18
groups_invariants: timeout 1800
groups_cover: mode cover
groups_cover: depth 27
groups_cover: timeout 1800

# Writing a VCD of this model takes minutes, so traces are kept as witness files only
vcd off

# With no traffic the tables and totals hold still, so a quiescent state that breaks the
# invariant within the bound is still there in the last step, and only that step is solved.
# The invariants task checks the invariants for the induction in every step instead.
bmc: skip 25
bmc_ci: skip 23

# The group tasks add the leg table, and the group check also solves its last step only. A
# bound of 26 did not finish within ten minutes of processor time, so it stops at 24.
groups: skip 23
groups_ci: skip 17

# The lifecycle task checks the in-flight form of the invariant in its last step, after the
# fastest lifecycle has completed. Its cover task only looks for the lifecycle in the last
# steps, and shows the assumptions can be met, so the lifecycle task skips that check.

[engines]
lifecycle: smtbmc --nopresat bitwuzla
~lifecycle: smtbmc bitwuzla

# The design is read without its own assertions, which these tools do not accept,
# and a shell module brings out the state that the properties read.
#
# The tables are cleared after reset before any read, so x constants (RAM read data in
# cycles without a read) are taken as zero and registers whose input is constant hold that
# constant from the start. This removes the constant upper bits of IDs, accounts and terms.
[script]
~grouped: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_exec_amt.sv mrg_expo_mul.sv mrg_expo_ord.sv mrg_expo_rpt.sv mrg_expo.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo_dut.sv --top mrg_fv_expo_dut
grouped: read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL -D MRG_FV_EXPO_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_leg.sv mrg_exec_amt.sv mrg_expo_mul.sv mrg_expo_ord.sv mrg_expo_rpt.sv mrg_expo.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo_dut.sv --top mrg_fv_expo_dut
quiescent: read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
cover: read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
invariants: read_slang -D MRG_FV_EXPO_INVARIANTS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
prove: read_slang -D MRG_FV_EXPO_INVARIANTS -D MRG_FV_EXPO_LEMMA -D MRG_FV_OID_LEMMA_ASSUMED mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_oid_lemma.sv mrg_fv_expo.sv --top mrg_fv_expo
lifecycle: read_slang -D MRG_FV_EXPO_INVARIANTS -D MRG_FV_EXPO_LIFECYCLE mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
lifecycle_cover: read_slang -D MRG_FV_EXPO_LIFECYCLE mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
group_quiescent: read_slang -D MRG_FV_EXPO_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
groups_cover: read_slang -D MRG_FV_EXPO_GROUPS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
groups_invariants: read_slang -D MRG_FV_EXPO_GROUPS -D MRG_FV_EXPO_INVARIANTS mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_expo.sv --top mrg_fv_expo
prep -flatten -top mrg_fv_expo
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
rtl/mrg_expo_mul.sv
rtl/mrg_expo_ord.sv
rtl/mrg_expo_rpt.sv
rtl/mrg_expo.sv
dv/formal/mrg_fv_pkg.sv
dv/formal/mrg_fv_oid_pkg.sv
dv/formal/mrg_fv_oid_probe.svh
dv/formal/mrg_fv_expo_dut.sv
dv/formal/mrg_fv_oid_lemma.sv
dv/formal/mrg_fv_expo.sv
