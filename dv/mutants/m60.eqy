[gold]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_ord_rx gold/rtl/mrg_pkg.sv gold/rtl/mrg_ord_rx.sv
prep -top mrg_ord_rx

[gate]
read_slang --ignore-assertions -D SYNTHESIS --top mrg_ord_rx rtl/mrg_pkg.sv rtl/mrg_ord_rx.sv
prep -top mrg_ord_rx

[strategy sat]
use sat
depth 10
