# The report stream of the level table. The older write-valid register feeds only the
# assertions, so synthesis drops it.

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_stp_rpt gold/rtl/mrg_pkg.sv gold/rtl/mrg_stp_rpt.sv
prep -top mrg_stp_rpt
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_stp_rpt rtl/mrg_pkg.sv rtl/mrg_stp_rpt.sv
prep -top mrg_stp_rpt
opt_clean

[strategy sat]
use sat
depth 10
