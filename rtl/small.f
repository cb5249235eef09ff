// Small build
-f rtl/core.f
rtl/mrg_small.sv
