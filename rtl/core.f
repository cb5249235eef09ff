// Package, library, units and top level
rtl/mrg_pkg.sv
rtl/mrg_oid_pkg.sv
rtl/mrg_cfg_pkg.sv

// Library
-f rtl/lib.f

// Units
rtl/mrg_ord_rx.sv
rtl/mrg_ref.sv
rtl/mrg_collar.sv
rtl/mrg_leg_lane.sv
rtl/mrg_vol_rx.sv
rtl/mrg_vol_merge.sv
rtl/mrg_vol_state.sv
rtl/mrg_vol_var.sv
rtl/mrg_vol.sv
rtl/mrg_band_sqrt.sv
rtl/mrg_band.sv
rtl/mrg_luld.sv
rtl/mrg_leg.sv
rtl/mrg_oid_table.sv
rtl/mrg_oid_pipe.sv
rtl/mrg_oid_commit.sv
rtl/mrg_oid.sv
rtl/mrg_exec_rx.sv
rtl/mrg_exec_merge.sv
rtl/mrg_exec_amt.sv
rtl/mrg_exec.sv
rtl/mrg_expo_mul.sv
rtl/mrg_expo_ord.sv
rtl/mrg_expo_rpt.sv
rtl/mrg_expo.sv
rtl/mrg_pos_ord.sv
rtl/mrg_pos_rpt.sv
rtl/mrg_pos.sv
rtl/mrg_stp_ord.sv
rtl/mrg_stp_rpt.sv
rtl/mrg_stp.sv
rtl/mrg_thr_bucket.sv
rtl/mrg_thr.sv
rtl/mrg_dec_egress.sv
rtl/mrg_dec.sv
rtl/mrg_cfg_stage.sv
rtl/mrg_cfg.sv

// Top
rtl/mrg_top.sv
