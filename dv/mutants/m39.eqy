[gold]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_dec gold/rtl/mrg_pkg.sv gold/rtl/lib/asap7/fakeregfile_128x64.sv gold/rtl/lib/asap7/fakeregfile_64x64.sv gold/rtl/lib/asap7/fakeregfile_32x46.sv gold/rtl/lib/mrg_fifo.sv gold/rtl/lib/mrg_ram_1r1w.sv gold/rtl/mrg_dec_egress.sv gold/rtl/mrg_dec.sv
prep -top mrg_dec
memory_map
opt_clean

[gate]
read_slang --ignore-assertions -D SYNTHESIS -D MRG_RAM_BEHAVIOURAL --top mrg_dec rtl/mrg_pkg.sv rtl/lib/asap7/fakeregfile_128x64.sv rtl/lib/asap7/fakeregfile_64x64.sv rtl/lib/asap7/fakeregfile_32x46.sv rtl/lib/mrg_fifo.sv rtl/lib/mrg_ram_1r1w.sv rtl/mrg_dec_egress.sv rtl/mrg_dec.sv
prep -top mrg_dec
memory_map
opt_clean

[strategy sat]
use sat
depth 10
