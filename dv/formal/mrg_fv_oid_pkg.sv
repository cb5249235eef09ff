// Open-order lookup state for the formal jobs

package mrg_fv_oid_pkg;

  import mrg_pkg::*;
  import mrg_oid_pkg::*;

  // One lookup pipeline, from the read stage to the last stage before commit
  typedef struct packed {
    logic [OidLastStage:OidReadStage]              valid;
    logic [OidLastStage:OidReadStage][IdWidth-1:0] id;
    oid_sets_t [OidLastStage:OidReadStage]         sets;
    oid_view_t [OidLastStage:OidViewStage]         view;
    oid_order_t [OidSlots-1:0]                     rd_order;
    oid_request_t [OidSlots-1:0]                   rd_request;
    oid_report_t [OidSlots-1:0]                    rd_report;
  } fv_oid_pipe_t;

  // Lookup pipelines, lookup summary for the exposure unit and commit stage of mrg_oid
  typedef struct packed {
    fv_oid_pipe_t                                   ord;
    fv_oid_pipe_t                                   rpt;
    ord_iss_t [OidLastStage:OidReadStage]           ord_data;
    rpt_iss_t                                       rpt_data;
    logic [UnitWidth-1:0]                           unit;
    logic [TickWidth-1:0]                           tick;
    logic [SecWidth-1:0]                            security;
    logic [OidLookupOffset:OidDataStage+1]          look_valid;
    oid_look_t [OidLookupOffset:OidDataStage+1]     look;
    logic                                           ord_commit_valid;
    logic                                           rpt_commit_valid;
    logic                                           accepted;
    oid_order_res_t [1:0]                           ord_res;
    oid_report_res_t [1:0]                          rpt_res;
    oid_order_wr_t                                  order_wr;
    oid_order_wr_t                                  order_wr_q1;
    oid_order_wr_t                                  order_wr_q2;
    oid_report_wr_t                                 report_wr;
    oid_report_wr_t                                 report_wr_q1;
    oid_report_wr_t                                 report_wr_q2;
    logic                                           res_valid;
    oid_rpt_res_t                                   res;
  } fv_oid_state_t;

  // Leg records of the exposure job, the fewest the RAM wrapper accepts, so that the leg
  // table clears in step with the open-order table
  localparam int unsigned FvExpoLegRecords = 2;

  function automatic mrg_cfg_t fv_expo_leg_cfg(input mrg_cfg_t cfg, input int unsigned records);
    mrg_cfg_t leg_cfg;
    leg_cfg = cfg;
    leg_cfg.leg_records = records;
    return leg_cfg;
  endfunction

endpackage
