# The leg unit from reset with four records, its head and order write compared at group commits.
# The head takes its reset value only until the first read of the free list, and no group can
# commit before the sweep ends.

[gold]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_leg_proof gold/rtl/mrg_pkg.sv gold/rtl/mrg_oid_pkg.sv gold/rtl/lib/mrg_ram_1r1w.sv gold/rtl/mrg_leg.sv dv/mutants/mrg_leg_proof.sv
prep -top mrg_leg_proof
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_leg_proof rtl/mrg_pkg.sv rtl/mrg_oid_pkg.sv rtl/lib/mrg_ram_1r1w.sv rtl/mrg_leg.sv dv/mutants/mrg_leg_proof.sv
prep -top mrg_leg_proof
flatten
memory_map
opt_clean

[match mrg_leg_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match iss_valid_i
gold-match iss_i
gold-match grp_iss_i
gold-match iss_lane_i
gold-match bank_rsp_i
gold-match commit_valid_i
gold-match commit_accept_i
gold-match rpt_req_valid_i
gold-match rpt_req_i
gold-match report_wr_i
gold-match result_o

# Match the issue pipeline and the free list as well, which the head never reaches
gold-match /u_leg\.(stage_q|tick_q|unit_q)\[\d+\]/
gold-match /u_leg\.u_list\.g_flops\.words\[\d+\]/
gold-match u_leg.u_list.rd_data

# Most partitions are plain copies and pass by induction. The others hold the free list queue
# from reset, and signal correspondence leaves the head to property directed reachability.
[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc scorr; orpos; pdr
depth 20
timeout 1200
