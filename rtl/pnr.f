// Layout build
-f rtl/core.f
rtl/mrg_pnr.sv
