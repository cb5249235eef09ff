# m75: the gold and the mutated report path side by side, proved equal by induction.
# The miter and its invariants are in mrg_exec_miter.sv.

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
# Each design on its own, flattened, with its registers exposed as outputs, except the
# operands, part products and values of the two reservation chains. async2sync and the names
# of mrg_exec_miter.tcl expose the raw state of a register with an asynchronous reset rather
# than the value it shows during reset, and splitnets gives each register a port of its own,
# so that the solver can substitute each equal register of one design by the other's.
read_slang --ignore-assertions -D SYNTHESIS --top mrg_exec ../../gold/rtl/mrg_pkg.sv ../../gold/rtl/mrg_exec_rx.sv ../../gold/rtl/mrg_exec_merge.sv ../../gold/rtl/mrg_exec_amt.sv ../../gold/rtl/mrg_exec.sv
hierarchy -top mrg_exec
proc
flatten
memory_map
opt_expr
opt_clean
async2sync
tcl ../../dv/mutants/mrg_exec_miter.tcl
splitnets -driver w:* w:u_amt.before_* %d w:u_amt.after_* %d
expose -dff w:* w:u_amt.before_* %d w:u_amt.after_* %d
rename mrg_exec mrg_exec_gold
design -stash gold

read_slang --ignore-assertions -D SYNTHESIS --top mrg_exec ../../rtl/mrg_pkg.sv ../../rtl/mrg_exec_rx.sv ../../rtl/mrg_exec_merge.sv ../../rtl/mrg_exec_amt.sv ../../rtl/mrg_exec.sv
hierarchy -top mrg_exec
proc
flatten
memory_map
opt_expr
opt_clean
async2sync
tcl ../../dv/mutants/mrg_exec_miter.tcl
splitnets -driver w:* w:u_amt.before_* %d w:u_amt.after_* %d
expose -dff w:* w:u_amt.before_* %d w:u_amt.after_* %d
rename mrg_exec mrg_exec_gate
design -stash gate

# Both in one design, every output and exposed register compared, and the chains exposed
design -copy-from gold -as mrg_exec_gold mrg_exec_gold
design -copy-from gate -as mrg_exec_gate mrg_exec_gate
miter -equiv -flatten mrg_exec_gold mrg_exec_gate mrg_exec_pair
expose -dff mrg_exec_pair/w:gold.u_amt.before_* mrg_exec_pair/w:gold.u_amt.after_* mrg_exec_pair/w:gate.u_amt.before_* mrg_exec_pair/w:gate.u_amt.after_*
read_slang ../../gold/rtl/mrg_pkg.sv ../../dv/mutants/mrg_exec_miter.sv
prep -top mrg_exec_miter
flatten
