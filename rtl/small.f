// Small build
+incdir+rtl
-f rtl/core.f
rtl/mrg_small.sv
