// Large build
+incdir+rtl
-f rtl/core.f
rtl/mrg_large.sv
