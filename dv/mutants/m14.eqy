# Both designs are built with two accounts, the fewest the RAM wrapper accepts. The mutated
# read enable does not depend on the account count, and at 64 accounts the proof takes over
# 20 minutes on one core.

[gold]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_expo -G CFG=mrg_pkg::mrg_cfg_t'{ord_lanes:1,rpt_lanes:1,md_lanes:1,instruments:4,accounts:2,open_orders:8,oid_sets:2,sessions:2,classes:16,leg_records:4} gold/rtl/mrg_pkg.sv gold/rtl/lib/mrg_ram_1r1w.sv gold/rtl/mrg_expo_mul.sv gold/rtl/mrg_expo_ord.sv gold/rtl/mrg_expo_rpt.sv gold/rtl/mrg_expo.sv
prep -top mrg_expo
memory_map
opt -full

[gate]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_expo -G CFG=mrg_pkg::mrg_cfg_t'{ord_lanes:1,rpt_lanes:1,md_lanes:1,instruments:4,accounts:2,open_orders:8,oid_sets:2,sessions:2,classes:16,leg_records:4} rtl/mrg_pkg.sv rtl/lib/mrg_ram_1r1w.sv rtl/mrg_expo_mul.sv rtl/mrg_expo_ord.sv rtl/mrg_expo_rpt.sv rtl/mrg_expo.sv
prep -top mrg_expo
memory_map
opt -full

[strategy sat]
use sat
depth 10

# Prove each memory of the report side as one partition
[partition *]
merge u_rpt.u_ord.g_flops.words*
merge u_rpt.u_own.g_flops.words*
