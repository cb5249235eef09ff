# m110: the gold and the mutated plan unit side by side, proved equal by induction.
# The miter and its invariants are in mrg_luld_miter.sv.

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
# Each design on its own in the wrapper that shows the plan write only with its valid flag,
# flattened, with its registers exposed as outputs except the entries of U + 5 and the pad.
# These differ while their valid flag is clear and are compared by the miter's wrapper.
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_luld_proof ../../gold/rtl/mrg_pkg.sv ../../gold/rtl/lib/mrg_ram_1r1w.sv ../../gold/rtl/mrg_luld.sv ../../dv/mutants/mrg_luld_proof.sv
hierarchy -top mrg_luld_proof
proc
flatten
memory_map
opt_expr
opt_clean
async2sync
tcl ../../dv/mutants/mrg_exec_miter.tcl
tcl ../../dv/mutants/mrg_luld_miter.tcl table
splitnets -driver
expose -dff
delete -port w:u_luld.entry5_q* w:u_luld.pad_entry_q*
rename mrg_luld_proof mrg_luld_gold
design -stash gold

read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_luld_proof ../../rtl/mrg_pkg.sv ../../rtl/lib/mrg_ram_1r1w.sv ../../rtl/mrg_luld.sv ../../dv/mutants/mrg_luld_proof.sv
hierarchy -top mrg_luld_proof
proc
flatten
memory_map
opt_expr
opt_clean
async2sync
tcl ../../dv/mutants/mrg_exec_miter.tcl
tcl ../../dv/mutants/mrg_luld_miter.tcl table
splitnets -driver
expose -dff
delete -port w:u_luld.entry5_q* w:u_luld.pad_entry_q*
rename mrg_luld_proof mrg_luld_gate
design -stash gate

# Both in one design, with the entries and the stages of the edges exposed for the wrapper
design -copy-from gold -as mrg_luld_gold mrg_luld_gold
design -copy-from gate -as mrg_luld_gate mrg_luld_gate
miter -equiv -flatten mrg_luld_gold mrg_luld_gate mrg_luld_pair
expose mrg_luld_pair/w:gold.u_luld.entry5_q* mrg_luld_pair/w:gate.u_luld.entry5_q* mrg_luld_pair/w:gold.u_luld.valid[345]_q mrg_luld_pair/w:gold.u_luld.price[34]_q mrg_luld_pair/w:gold.u_luld.minimum[34]_q mrg_luld_pair/w:gold.u_luld.*_at_minimum[34]_q
tcl ../../dv/mutants/mrg_luld_miter.tcl pad
read_slang ../../gold/rtl/mrg_pkg.sv ../../dv/mutants/mrg_luld_miter.sv
prep -top mrg_luld_miter
flatten
