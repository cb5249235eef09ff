// Library
rtl/lib/mrg_rst_sync.sv
rtl/lib/mrg_ram_1r1w.sv
rtl/lib/mrg_ram_nr1w.sv
rtl/lib/mrg_fifo.sv
rtl/lib/mrg_recip_rom.sv
