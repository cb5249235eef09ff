# Unit testbenches

TESTS += tb_mrg_expo

tb_mrg_expo_TOP := tb_mrg_expo
tb_mrg_expo_LISTS := dv/unit/tb_mrg_expo.f
tb_mrg_expo_SEED := 1
