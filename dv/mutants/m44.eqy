# The receiver from reset, its report compared while valid

[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_exec_rx_proof gold/rtl/mrg_pkg.sv gold/rtl/mrg_exec_rx.sv dv/mutants/mrg_exec_rx_proof.sv
prep -top mrg_exec_rx_proof
flatten
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_exec_rx_proof rtl/mrg_pkg.sv rtl/mrg_exec_rx.sv dv/mutants/mrg_exec_rx_proof.sv
prep -top mrg_exec_rx_proof
flatten
opt_clean

# Match the ports only, because the type check register takes another value after reset.
# Every path to the last beat passes the first, which writes it again.
[match mrg_exec_rx_proof]
nodefault
gold-match clk
gold-match rst_n
gold-match init_done_i
gold-match s_tvalid_i
gold-match s_tready_o
gold-match s_tdata_i
gold-match s_tkeep_i
gold-match s_tlast_i
gold-match result_o

# Property directed reachability finds the invariant that ties the register to the beat count
[strategy pdr]
use sby
engine abc pdr
depth 20
