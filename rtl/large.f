// Large build
-f rtl/core.f
rtl/mrg_large.sv
