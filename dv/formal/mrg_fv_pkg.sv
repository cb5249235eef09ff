// Formal build sizes

package mrg_fv_pkg;

  import mrg_pkg::*;

  // Decision unit with two order lanes, four for the reachability run
`ifdef MRG_FV_DEC_FOUR_LANES
  localparam int unsigned FvDecLanes = 4;
`else
  localparam int unsigned FvDecLanes = 2;
`endif

  localparam mrg_cfg_t FvDecCfg = '{
      ord_lanes: FvDecLanes,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 4,
      accounts: 2,
      open_orders: 8,
      oid_sets: 2,
      sessions: 2,
      classes: 16,
      leg_records: 4,
      securities: 4,
      stp_groups: 4
  };

  // Order lanes, instrument table and collar
  localparam mrg_cfg_t FvBandCfg = '{
      ord_lanes: 2,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 4,
      accounts: 2,
      open_orders: 8,
      oid_sets: 2,
      sessions: 2,
      classes: 16,
      leg_records: 4,
      securities: 4,
      stp_groups: 4
  };

  // Open-order table, exposure and report path, the smallest table the RAMs accept
  localparam mrg_cfg_t FvExpoCfg = '{
      ord_lanes: 1,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 4,
      accounts: 2,
      open_orders: 8,
      oid_sets: 2,
      sessions: 2,
      classes: 16,
      leg_records: 4,
      securities: 4,
      stp_groups: 4
  };

  // Lowest nonzero reason, as the specification ranks rejects
  function automatic logic [ReasonWidth-1:0] fv_lowest(input logic [ReasonWidth-1:0] a,
                                                       input logic [ReasonWidth-1:0] b);
    if (a == '0) return b;
    if (b == '0) return a;
    return (a < b) ? a : b;
  endfunction

endpackage
