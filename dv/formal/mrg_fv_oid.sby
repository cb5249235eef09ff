[tasks]
prove

[options]
prove: mode prove
prove: depth 2
prove: timeout 3600

[engines]
smtbmc bitwuzla

# The design is read without its own assertions, and a shell module brings out the state
# that the lemma reads. Unknown constants are taken as zero, as in the exposure job.
[script]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL mrg_pkg.sv mrg_oid_pkg.sv mrg_ram_1r1w.sv mrg_ram_nr1w.sv mrg_oid_table.sv mrg_oid_pipe.sv mrg_oid_commit.sv mrg_oid.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_oid_dut.sv --top mrg_fv_oid_dut
read_slang mrg_pkg.sv mrg_oid_pkg.sv mrg_fv_pkg.sv mrg_fv_oid_pkg.sv mrg_fv_oid_lemma.sv mrg_fv_oid.sv --top mrg_fv_oid
prep -flatten -top mrg_fv_oid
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
dv/formal/mrg_fv_pkg.sv
dv/formal/mrg_fv_oid_pkg.sv
dv/formal/mrg_fv_oid_probe.svh
dv/formal/mrg_fv_oid_dut.sv
dv/formal/mrg_fv_oid_lemma.sv
dv/formal/mrg_fv_oid.sv
