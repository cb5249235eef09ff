// Layout build
+incdir+rtl
-f rtl/core.f
rtl/mrg_pnr.sv
