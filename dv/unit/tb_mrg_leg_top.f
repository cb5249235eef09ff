-f rtl/macros.f
-f rtl/small.f
dv/unit/tb_mrg_leg_top.sv
-f dv/formal/sva.f
