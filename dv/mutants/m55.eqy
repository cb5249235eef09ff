# Every arm of the report case sets expected, so its default never reaches an output. The
# proof covers the evaluation function alone, because the mutant changes nothing else and the
# commit stage takes the function's whole result.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_oid_eval_proof gold/rtl/mrg_pkg.sv gold/rtl/mrg_oid_pkg.sv dv/mutants/mrg_oid_eval_proof.sv
prep -top mrg_oid_eval_proof

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_oid_eval_proof rtl/mrg_pkg.sv rtl/mrg_oid_pkg.sv dv/mutants/mrg_oid_eval_proof.sv
prep -top mrg_oid_eval_proof

[strategy sat]
use sat
depth 1
