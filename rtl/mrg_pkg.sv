// Merenguix-PTR package

package mrg_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned ord_lanes;
    int unsigned rpt_lanes;
    int unsigned md_lanes;
    int unsigned instruments;
    int unsigned accounts;
    int unsigned open_orders;
    int unsigned oid_sets;
    int unsigned sessions;
    int unsigned classes;
    int unsigned leg_records;
    int unsigned securities;
    int unsigned stp_groups;
  } mrg_cfg_t;

  localparam mrg_cfg_t CFG_SMALL = '{
      ord_lanes: 1,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 2048,
      accounts: 64,
      open_orders: 8192,
      oid_sets: 1024,
      sessions: 16,
      classes: 16,
      leg_records: 1024,
      securities: 512,
      stp_groups: 16
  };

  localparam mrg_cfg_t CFG_LARGE = '{
      ord_lanes: 4,
      rpt_lanes: 4,
      md_lanes: 2,
      instruments: 16384,
      accounts: 1024,
      open_orders: 65536,
      oid_sets: 8192,
      sessions: 64,
      classes: 16,
      leg_records: 8192,
      securities: 4096,
      stp_groups: 64
  };

  // Reduced sizes for the layout run
  localparam mrg_cfg_t CFG_PNR = '{
      ord_lanes: 1,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 64,
      accounts: 16,
      open_orders: 512,
      oid_sets: 64,
      sessions: 4,
      classes: 16,
      leg_records: 16,
      securities: 16,
      stp_groups: 4
  };

  // Fixed widths of message fields and internal records
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned MsgBeats = 4;
  localparam int unsigned MsgWidth = BeatWidth * MsgBeats;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned InstrWidth = 16;
  localparam int unsigned AcctWidth = 16;
  localparam int unsigned SessWidth = 8;
  localparam int unsigned PriceWidth = 32;
  localparam int unsigned QtyWidth = 32;
  localparam int unsigned IdWidth = 64;
  localparam int unsigned TickWidth = 16;
  localparam int unsigned UnitWidth = PriceWidth + TickWidth;
  localparam int unsigned AmountWidth = 63;
  localparam int unsigned TotalWidth = 64;
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned ClassWidth = 4;
  localparam int unsigned ReasonWidth = 8;
  localparam int unsigned WidthWidth = 24;
  localparam int unsigned FactorWidth = 12;
  localparam int unsigned KWidth = 4;
  localparam int unsigned IntervalWidth = 32;

  // Positions across venues. Share totals are cumulative modulo 2^64, and the
  // open quantity of every slot at the largest quantity stays far below that.
  localparam int unsigned SecWidth = 16;
  localparam int unsigned ShareWidth = 64;
  localparam int unsigned ShareLimitWidth = 63;
  localparam int unsigned ShareSumWidth = QtyWidth + 2;
  localparam int unsigned OutsideSideBit = 8;

  // Multi-leg fields. Order beat 0 carries the leg index in bits 10:9 and the leg
  // count in bits 13:11. Report beat 0 carries the leg index of a fill in bits 23:16.
  localparam int unsigned LegMin = 2;
  localparam int unsigned LegMax = 4;
  localparam int unsigned LegIndexWidth = 2;
  localparam int unsigned LegCountWidth = 3;
  localparam int unsigned LegIndexLsb = 9;
  localparam int unsigned LegCountLsb = 11;
  localparam int unsigned RptLegLsb = 16;
  localparam int unsigned RptLegWidth = 8;
  localparam int unsigned LegRecordWidthMax = 13;
  localparam int unsigned LegTimeoutWidth = 16;
  localparam int unsigned LegTimeoutReset = 1024;
  localparam int unsigned LegTimeoutMin = 4;
  localparam int unsigned LegBanks = 2;

  // Four leg notionals below 2^63 each sum below 2^65
  localparam int unsigned GroupTotalWidth = AmountWidth + 2;

  // Open-order table geometry
  localparam int unsigned OidBanks = 4;
  localparam int unsigned OidWays = 4;
  localparam int unsigned OidSetWidthMax = 13;
  localparam int unsigned OidSlotWidth = 2 + OidSetWidthMax + 2;

  // Volatility and band arithmetic
  localparam int unsigned DeltaWidth = 16;
  localparam int unsigned CountWidth = 11;
  localparam int unsigned Moment1Width = 34;
  localparam int unsigned Moment2Width = 48;
  localparam int unsigned VarWidth = 48;
  localparam int unsigned SigmaWidth = 24;
  localparam int unsigned RecipWidth = 25;
  localparam int unsigned RecipShift = 24;
  localparam int unsigned KMin = 4;
  localparam int unsigned KMax = 10;

  // Limit-up and limit-down plan. A status message carries the state in beat 0
  // bits 11:8, the extension count in bits 15:12 and the auction reference price
  // in bits 47:16, and the published low and high edges in beat 1.
  localparam int unsigned PlanStateWidth = 3;
  localparam int unsigned ExtWidth = 3;
  localparam int unsigned ExtMax = 7;
  localparam int unsigned FractionWidth = 16;
  localparam int unsigned StatusStateLsb = 8;
  localparam int unsigned StatusStateWidth = 4;
  localparam int unsigned StatusExtLsb = 12;
  localparam int unsigned StatusExtWidth = 4;
  localparam int unsigned StatusPriceLsb = 16;

  // Self-trade prevention. Each instrument has eight level slots in four banks
  // of two. A slot's live count is its added count less its removed count,
  // modulo 2^W, where W is wide enough for two references per open-order slot.
  localparam int unsigned StpGroupWidthMax = 6;
  localparam int unsigned StpBanks = 4;
  localparam int unsigned StpBankSlots = 2;
  localparam int unsigned StpSlots = StpBanks * StpBankSlots;
  localparam int unsigned StpBankWidth = 2;
  localparam int unsigned StpSlotWidth = 1;
  localparam int unsigned StpRemoveWidth = 2;
  localparam int unsigned StpCountWidthMax = 19;

  // Pipeline and visibility constants, in cycles
  localparam int unsigned PassLatency = 20;
  localparam int unsigned SerialEntry = 2;
  localparam int unsigned LaneResultOffset = 4;
  localparam int unsigned OidLookupOffset = 4;
  localparam int unsigned CommitOffset = 9;
  localparam int unsigned RptMergeEntry = 2;
  localparam int unsigned RptCommitOffset = 9;
  localparam int unsigned RptResultOffset = 10;
  localparam int unsigned RptAmountOffset = 14;
  localparam int unsigned RptVisible = 16;
  localparam int unsigned BusyWindow = 8;
  localparam int unsigned MdMergeEntry = 2;
  localparam int unsigned VolResultOffset = 12;
  localparam int unsigned MdVisible = 34;
  localparam int unsigned CollarResultOffset = 6;
  localparam int unsigned CfgVisible = 3;
  localparam int unsigned LegSpacing = MsgBeats;
  localparam int unsigned LegFreeVisible = 3;
  localparam int unsigned PosLaneOffset = 4;
  localparam int unsigned PosIssueOffset = 2;
  localparam int unsigned SecLimitVisible = 3;
  localparam int unsigned RptInstrRead = 1;
  localparam int unsigned PosAmountOffset = 14;
  localparam int unsigned SnapReadToRsp = 3;
  localparam int unsigned SnapBound = 10;

  // Order message types
  typedef enum logic [7:0] {
    ORD_NEW     = 8'h01,
    ORD_CANCEL  = 8'h02,
    ORD_REPLACE = 8'h03,
    ORD_LEG     = 8'h04,
    ORD_REJECT  = 8'h80
  } ord_type_e;

  // Execution report types
  typedef enum logic [7:0] {
    RPT_ACK       = 8'h20,
    RPT_PARTIAL   = 8'h21,
    RPT_FILL      = 8'h22,
    RPT_CANCELLED = 8'h23,
    RPT_REPLACED  = 8'h24,
    RPT_REJECTED  = 8'h25,
    RPT_OUTSIDE   = 8'h26
  } rpt_type_e;

  // Market-data types
  typedef enum logic [7:0] {
    MD_TRADE  = 8'h30,
    MD_QUOTE  = 8'h31,
    MD_STATUS = 8'h32
  } md_type_e;

  // Trading states. A status message carries codes 1 to 4, and zero is the state
  // that the initialization leaves, which no message carries.
  typedef enum logic [PlanStateWidth-1:0] {
    PLAN_UNKNOWN    = 3'd0,
    PLAN_NONE       = 3'd1,
    PLAN_CONTINUOUS = 3'd2,
    PLAN_AUCTION    = 3'd3,
    PLAN_HALTED     = 3'd4
  } plan_state_e;

  // Reject reasons, lowest code wins
  typedef enum logic [ReasonWidth-1:0] {
    RSN_NONE          = 8'd0,
    RSN_MALFORMED     = 8'd1,
    RSN_FIELD         = 8'd2,
    RSN_KILL          = 8'd3,
    RSN_INSTRUMENT    = 8'd4,
    RSN_RESTRICTED    = 8'd5,
    RSN_DUPLICATE     = 8'd6,
    RSN_UNKNOWN_ORDER = 8'd7,
    RSN_MISMATCH      = 8'd8,
    RSN_PENDING       = 8'd9,
    RSN_BUSY          = 8'd10,
    RSN_PRICE_BAND    = 8'd11,
    RSN_MAX_QTY       = 8'd12,
    RSN_MAX_NOTIONAL  = 8'd13,
    RSN_THR_SESSION   = 8'd14,
    RSN_THR_ACCOUNT   = 8'd15,
    RSN_OPEN_BUY      = 8'd16,
    RSN_OPEN_SELL     = 8'd17,
    RSN_LONG          = 8'd18,
    RSN_SHORT         = 8'd19,
    RSN_TABLE_FULL    = 8'd20,
    RSN_LEG_SEQUENCE  = 8'd21,
    RSN_GROUP_FULL    = 8'd22,
    RSN_GROUP_REPLACE = 8'd23,
    RSN_POSITION_LONG = 8'd24,
    RSN_POSITION_SHORT = 8'd25,
    RSN_HALTED        = 8'd26,
    RSN_LIMIT_UP      = 8'd27,
    RSN_LIMIT_DOWN    = 8'd28,
    RSN_SELF_TRADE    = 8'd29,
    RSN_STP_LEVELS    = 8'd30
  } reason_e;

  // Reject counters of the single-order set, of the set with multi-leg orders,
  // of the set with share limits, of the set with the plan reasons and of the
  // set with the self-trade reasons
  localparam int unsigned ReasonCount = 21;
  localparam int unsigned GroupReasonCount = 24;
  localparam int unsigned PosReasonCount = 26;
  localparam int unsigned PlanReasonCount = 29;
  localparam int unsigned StpReasonCount = 31;

  // Order kinds inside the pipeline
  typedef enum logic [1:0] {
    KIND_NONE    = 2'd0,
    KIND_NEW     = 2'd1,
    KIND_CANCEL  = 2'd2,
    KIND_REPLACE = 2'd3
  } ord_kind_e;

  // Report outcomes
  typedef enum logic [1:0] {
    RPT_OUT_APPLIED    = 2'd0,
    RPT_OUT_MALFORMED  = 2'd1,
    RPT_OUT_UNKNOWN    = 2'd2,
    RPT_OUT_UNEXPECTED = 2'd3
  } rpt_outcome_e;

  // Order message as decoded by the lane
  typedef struct packed {
    logic [MsgWidth-1:0]    raw;
    ord_kind_e              kind;
    logic [ReasonWidth-1:0] reason;
    logic                   sell;
    logic [SessWidth-1:0]   session;
    logic [AcctWidth-1:0]   account;
    logic [InstrWidth-1:0]  instrument;
    logic [PriceWidth-1:0]  price;
    logic [QtyWidth-1:0]    qty;
    logic [IdWidth-1:0]     id;
    logic [TimeWidth-1:0]   time_ns;
    logic                   kill;
  } ord_msg_t;

  // Early price and quantity, valid on the beat-1 handshake
  typedef struct packed {
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0]   qty;
  } ord_early_t;

  // Instrument static record
  typedef struct packed {
    logic                   valid;
    logic                   restricted;
    logic [ClassWidth-1:0]  iclass;
    logic [TickWidth-1:0]   tick;
    logic [QtyWidth-1:0]    max_qty;
    logic [AmountWidth-1:0] max_notional;
    logic [SecWidth-1:0]    security;
    logic                   plan_required;
  } instr_rec_t;

  // Committed band
  typedef struct packed {
    logic                  valid;
    logic [PriceWidth-1:0] low;
    logic [PriceWidth-1:0] high;
  } band_rec_t;

  // Plan entry: the state and edges in force for orders, one replica per order
  // lane in mrg_ref. The edges are zero in every state but CONTINUOUS and AUCTION.
  typedef struct packed {
    plan_state_e           state;
    logic [PriceWidth-1:0] low;
    logic [PriceWidth-1:0] high;
  } plan_rec_t;

  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    plan_rec_t             plan;
  } plan_wr_t;

  // Instrument table requests and responses
  typedef struct packed {logic [InstrWidth-1:0] instrument;} ref_req_t;

  typedef struct packed {
    instr_rec_t instr;
    band_rec_t  band;
    plan_rec_t  plan;
  } ref_rsp_t;

  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    instr_rec_t            instr;
  } instr_wr_t;

  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    band_rec_t             band;
  } band_wr_t;

  // Lane check result, presented to the shared units at issue + LaneResultOffset
  typedef struct packed {
    logic [ReasonWidth-1:0] reason;
    logic [AmountWidth-1:0] notional;
    logic [UnitWidth-1:0]   unit_notional;
    logic [TickWidth-1:0]   tick;
  } lane_res_t;

  // Serialized order issue
  typedef struct packed {
    ord_kind_e             kind;
    logic [LaneWidth-1:0]  lane;
    logic                  sell;
    logic [SessWidth-1:0]  session;
    logic [AcctWidth-1:0]  account;
    logic [InstrWidth-1:0] instrument;
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0]   qty;
    logic [IdWidth-1:0]    id;
    logic [TimeWidth-1:0]  time_ns;
  } ord_iss_t;

  // Open-order lookup summary for the exposure unit, at issue + OidLookupOffset
  typedef struct packed {
    logic                 hit;
    logic [QtyWidth-1:0]  live_qty;
    logic [UnitWidth-1:0] live_unit;
  } oid_look_t;

  // Merged execution report. Side, account and instrument are those of an
  // outside fill and zero for every other type.
  typedef struct packed {
    rpt_type_e             rtype;
    ord_kind_e             rej_kind;
    logic [PriceWidth-1:0] price;
    logic [QtyWidth-1:0]   qty;
    logic [IdWidth-1:0]    id;
    logic                  sell;
    logic [AcctWidth-1:0]  account;
    logic [InstrWidth-1:0] instrument;
  } rpt_iss_t;

  // Logical terms of an open order
  typedef struct packed {
    logic [QtyWidth-1:0]  qty;
    logic [UnitWidth-1:0] unit_notional;
  } terms_t;

  // Report commit result, from the open-order table to report amounts
  typedef struct packed {
    rpt_outcome_e          outcome;
    logic [AcctWidth-1:0]  account;
    logic                  sell;
    logic [TickWidth-1:0]  tick;
    logic [SecWidth-1:0]   security;
    logic [PriceWidth-1:0] fill_price;
    logic [QtyWidth-1:0]   fill_qty;
    logic                  is_fill;
    terms_t                live_before;
    terms_t                pend_before;
    logic                  pending_before;
    terms_t                live_after;
    terms_t                pend_after;
    logic                  pending_after;
  } oid_rpt_res_t;

  // Report-side exposure update
  typedef struct packed {
    logic [AcctWidth-1:0]   account;
    logic                   sell;
    logic [AmountWidth-1:0] released;
    logic                   pos_valid;
    logic [AmountWidth-1:0] pos_delta;
  } rpt_amt_t;

  // Account limits and throttle parameters
  typedef struct packed {
    logic [AmountWidth-1:0] max_open_buy;
    logic [AmountWidth-1:0] max_open_sell;
    logic [AmountWidth-1:0] max_long;
    logic [AmountWidth-1:0] max_short;
  } acct_lim_t;

  typedef struct packed {
    logic [IntervalWidth-1:0] interval;
    logic [IntervalWidth-1:0] burst;
  } thr_par_t;

  // Self-trade groups of an account, zero for none
  typedef struct packed {
    logic [StpGroupWidthMax-1:0] group;
    logic [StpGroupWidthMax-1:0] previous;
  } stp_acct_t;

  typedef struct packed {
    logic [AcctWidth-1:0] account;
    acct_lim_t            limits;
    thr_par_t             thr;
    stp_acct_t            stp;
  } acct_wr_t;

  typedef struct packed {
    logic [SessWidth-1:0] session;
    thr_par_t             thr;
  } sess_wr_t;

  // Class parameters. The auction fraction and step are unsigned Q0.16, and the
  // minimum collar width is in ticks.
  typedef struct packed {
    logic [KWidth-1:0]        k;
    logic [FactorWidth-1:0]   factor;
    logic [WidthWidth-1:0]    min_width;
    logic [WidthWidth-1:0]    max_width;
    logic [FractionWidth-1:0] auc_fraction;
    logic [FractionWidth-1:0] auc_step;
    logic [PriceWidth-1:0]    auc_min;
  } class_rec_t;

  // Status fields of a market-data message, decoded by the lane
  typedef struct packed {
    plan_state_e           state;
    logic [ExtWidth-1:0]   extension;
    logic [PriceWidth-1:0] auction_price;
    logic [PriceWidth-1:0] low;
    logic [PriceWidth-1:0] high;
  } md_status_t;

  // Merged market-data operation, from mrg_vol to mrg_luld in U. Status is set
  // for a status message and reband for a re-band operation of the sweep, and
  // both are clear for a trade or a quote.
  typedef struct packed {
    logic                  status;
    logic                  reband;
    logic [InstrWidth-1:0] instrument;
    md_status_t            fields;
  } luld_op_t;

  // Volatility result for one operation, to the band stage
  typedef struct packed {
    logic [InstrWidth-1:0]  instrument;
    logic                   ref_valid;
    logic [PriceWidth-1:0]  ref_price;
    logic                   var_defined;
    logic [VarWidth-1:0]    variance;
    class_rec_t             params;
  } vol_res_t;

  // Leg fields of an order message, registered with the message into A + 1
  typedef struct packed {
    logic                     leg;
    logic [LegIndexWidth-1:0] index;
    logic [LegCountWidth-1:0] count;
  } ord_leg_t;

  // Lane pacing from the lane part of mrg_leg, valid from A + 2 for the arrival in A.
  // outcomes is the k of the lane's hold, 1 while a group stays open.
  typedef struct packed {
    logic                     open;
    logic [LegCountWidth-1:0] outcomes;
  } leg_pace_t;

  // Unit of outcomes from the lane part to the serializer, in A + 1 of the unit's arrival
  typedef struct packed {
    logic                     group;
    logic                     broken;
    logic                     timeout;
    logic [LegCountWidth-1:0] outcomes;
  } leg_unit_t;

  // Terms of one leg, held by the lane part and written to the leg record
  typedef struct packed {
    logic                 sell;
    logic [TickWidth-1:0] tick;
    logic [UnitWidth-1:0] unit_notional;
    logic [QtyWidth-1:0]  qty;
  } leg_terms_t;

  // Held legs of a group, in the lane result of its last leg at A + 6
  typedef struct packed {
    logic                       buy_legs;
    logic                       sell_legs;
    logic [GroupTotalWidth-1:0] buy_held;
    logic [GroupTotalWidth-1:0] sell_held;
  } grp_lane_t;

  // Group fields of a serialized issue, beside ord_iss_t in I
  typedef struct packed {
    logic                     group;
    logic [LegCountWidth-1:0] tokens;
    logic                     bank;
  } grp_iss_t;

  // Held-leg bank read by the group commit, request in C - 1 and registered response in C
  typedef struct packed {
    logic                 valid;
    logic [LaneWidth-1:0] lane;
    logic                 bank;
  } leg_bank_req_t;

  // Legs 0 to n - 2 of the bank, the last leg comes with the issue
  typedef struct packed {leg_terms_t [LegMax-2:0] legs;} leg_bank_rsp_t;

  // Leg record reference, as held by the free list and the open-order entry
  typedef struct packed {
    logic [LegRecordWidthMax-1:0] index;
    logic                         generation;
  } leg_ref_t;

  // Self-trade level of one leg, recorded at the group's commit. The bank is the
  // leg's index.
  typedef struct packed {
    logic                    held;
    logic [StpSlotWidth-1:0] slot;
    logic [InstrWidth-1:0]   instrument;
  } leg_stp_t;

  // Leg record, order half, written at the group's commit
  typedef struct packed {
    logic                                   generation;
    logic [LegCountWidth-1:0]               count;
    leg_terms_t [LegMax-1:0]                legs;
    logic [LegMax-1:0][SecWidth-1:0]        securities;
    leg_stp_t [LegMax-1:0]                  stp;
  } leg_order_t;

  // Leg record, report half of one leg
  typedef struct packed {
    logic                done;
    logic [QtyWidth-1:0] remaining;
  } leg_fill_t;

  // Leg record, report half, written at the report commit
  typedef struct packed {
    logic                   generation;
    leg_fill_t [LegMax-1:0] legs;
  } leg_report_t;

  // Free record at the head of the read-ahead queue, to the group commit in C
  typedef struct packed {
    logic     valid;
    leg_ref_t head;
  } leg_alloc_t;

  // Group commit write of a leg record
  typedef struct packed {
    logic                         valid;
    logic [LegRecordWidthMax-1:0] index;
    leg_order_t                   order;
  } leg_order_wr_t;

  // Report-stream leg read, from the open-order view in R + 3
  typedef struct packed {
    logic                         group;
    logic [LegRecordWidthMax-1:0] index;
    logic [RptLegWidth-1:0]       leg;
    logic [IdWidth-1:0]           id;
  } leg_rpt_req_t;

  // Leg state of a report in its commit cycle R + 9, forwarded from every earlier commit
  typedef struct packed {
    leg_order_t              order;
    leg_fill_t [LegMax-1:0]  fills;
    logic                    leg_in_range;
  } leg_rpt_rsp_t;

  // Report commit write of a leg record, freeing it when the group closes
  typedef struct packed {
    logic                         valid;
    logic                         free;
    logic [LegRecordWidthMax-1:0] index;
    leg_report_t                  report;
  } leg_report_wr_t;

  // Change of one leg at a report commit
  typedef struct packed {
    logic                 sell;
    logic [UnitWidth-1:0] unit_notional;
    logic [QtyWidth-1:0]  released_qty;
    logic [SecWidth-1:0]  security;
  } grp_leg_delta_t;

  // Group part of a report result, beside oid_rpt_res_t in R + 10. For a fill the
  // single-order sell and tick fields carry the filled leg's.
  typedef struct packed {
    logic                        group;
    grp_leg_delta_t [LegMax-1:0] legs;
  } grp_rpt_res_t;

  // Report-side exposure update of both sides, in R + 14
  typedef struct packed {
    logic [AcctWidth-1:0]   account;
    logic [AmountWidth-1:0] buy_released;
    logic [AmountWidth-1:0] sell_released;
    logic                   pos_valid;
    logic [AmountWidth-1:0] pos_delta;
    logic                   pos_sell;
  } grp_amt_t;

  // Security limits record, one replica per order lane in mrg_ref
  typedef struct packed {
    logic                       enable;
    logic [ShareLimitWidth-1:0] max_long;
    logic [ShareLimitWidth-1:0] max_short;
  } sec_lim_t;

  typedef struct packed {
    logic [SecWidth-1:0] security;
    sec_lim_t            limits;
  } sec_wr_t;

  // Report copy of the instrument fields, for outside fills
  typedef struct packed {
    logic                 valid;
    logic [TickWidth-1:0] tick;
    logic [SecWidth-1:0]  security;
  } ins_rpt_t;

  // Share terms of one leg of a unit, from the lane part in A + 4 and from the
  // serializer in I + 2. A single new order or replace is leg 0. The limit is
  // the maximum long for a buy and the maximum short for a sell, and the total
  // is the unit's quantity on the leg's security and side.
  typedef struct packed {
    logic                       check;
    logic [SecWidth-1:0]        security;
    logic                       sell;
    logic [QtyWidth-1:0]        qty;
    logic [ShareSumWidth-1:0]   total;
    logic [ShareLimitWidth-1:0] limit;
  } pos_leg_t;

  typedef struct packed {
    logic [LegMax-1:0]     valid;
    pos_leg_t [LegMax-1:0] legs;
  } pos_lane_t;

  // Share release of one leg table at a report, and the position change
  typedef struct packed {
    logic                valid;
    logic [SecWidth-1:0] security;
    logic                sell;
    logic [QtyWidth-1:0] shares;
  } pos_rel_t;

  typedef struct packed {
    pos_rel_t [LegMax-1:0] legs;
    logic                  pos_valid;
    logic [SecWidth-1:0]   pos_security;
    logic                  pos_sell;
    logic [QtyWidth-1:0]   pos_qty;
  } pos_amt_t;

  // Staged share read of one security
  typedef struct packed {logic [SecWidth-1:0] security;} pos_snap_req_t;

  typedef struct packed {
    logic [ShareWidth-1:0] position;
    logic [ShareWidth-1:0] open_buy;
    logic [ShareWidth-1:0] open_sell;
  } pos_snap_rsp_t;

  // Self-trade terms of one leg of a unit, from the lane part in A + 4 and from
  // the serializer in I + 2. A single new order or replace is leg 0. crossed is
  // set for a group two of whose legs on one instrument and opposite sides
  // cross each other.
  typedef struct packed {
    logic [InstrWidth-1:0] instrument;
    logic                  sell;
    logic [PriceWidth-1:0] price;
  } stp_leg_t;

  typedef struct packed {
    logic [LegMax-1:0]     valid;
    logic                  crossed;
    stp_leg_t [LegMax-1:0] legs;
  } stp_lane_t;

  // Level reference of one term or leg, chosen for the commit in C
  typedef struct packed {
    logic                    held;
    logic [StpBankWidth-1:0] bank;
    logic [StpSlotWidth-1:0] slot;
  } stp_ref_t;

  typedef struct packed {stp_ref_t [LegMax-1:0] legs;} stp_commit_t;

  // References removed from one bank's row by a report, 0 to 2 per slot
  typedef struct packed {
    logic                                        valid;
    logic [InstrWidth-1:0]                       instrument;
    logic [StpBankSlots-1:0][StpRemoveWidth-1:0] amount;
  } stp_rel_t;

  typedef struct packed {stp_rel_t [StpBanks-1:0] banks;} stp_amt_t;

  // Staged level read of one instrument. A slot with a live count of zero
  // returns zero in every field.
  typedef struct packed {logic [InstrWidth-1:0] instrument;} stp_snap_req_t;

  typedef struct packed {
    logic [StpGroupWidthMax-1:0] group;
    logic                        sell;
    logic [PriceWidth-1:0]       price;
    logic [StpCountWidthMax-1:0] live;
  } stp_level_t;

  typedef struct packed {stp_level_t [StpSlots-1:0] slots;} stp_snap_rsp_t;

  // Counter events of the multi-leg set, one commit per cycle
  typedef struct packed {
    logic [LegCountWidth-1:0] outcomes;
    logic                     grp_accepted;
    logic                     grp_rejected;
    logic                     grp_broken;
    logic                     grp_timeout;
  } cnt_grp_ev_t;

  // Counter events. An outside fill is counted by its own counters, applied
  // or, with outcome unknown, dropped.
  typedef struct packed {
    logic                   ord_valid;
    logic [ReasonWidth-1:0] ord_reason;
    logic                   rpt_valid;
    rpt_outcome_e           rpt_outcome;
    logic                   rpt_outside;
    logic [3:0]             rpt_malformed;
    logic                   md_applied;
    logic [1:0]             md_malformed;
    logic                   st_applied;
    logic [1:0]             st_malformed;
  } cnt_ev_t;

  // Open-order hash masks, generated by scripts/gen_hash_masks.py
  // Set bit j of bank b is the parity of id & OidHashMask[b][j]
  localparam logic [IdWidth-1:0] OidHashMask[OidBanks][OidSetWidthMax] = '{
      '{
          64'h7B72CD6DEC4A549F,
          64'h2554A2779A578DCE,
          64'hA882B8D9BC86DDCC,
          64'hE54AF6A657F9DAB0,
          64'h57C7F47BE9CEECF1,
          64'h70850C80ECF2C677,
          64'h288810CF631403E7,
          64'h9806A42CBF45E718,
          64'h83D68661B1FBE0D2,
          64'hEFA3EA0FA8D602CC,
          64'hA14CE96815D7F609,
          64'hFA0E96923565E566,
          64'hE4EAFDC40A04AC6E
      },
      '{
          64'h33D5868FE1AE5CD1,
          64'h30F90AA1E9CEEB54,
          64'h62E33E2C1CF09D5C,
          64'hC6E9C00285E92A46,
          64'hF3CFCA373F6C1C04,
          64'h026DE4BDFBD4D741,
          64'h594429D95781C787,
          64'h257B3E4469D04AC3,
          64'h9A4FA1AA497D4277,
          64'hB777AF9DAA4E59B2,
          64'h9443F3A379D2FAF0,
          64'h2743CF59018BFA71,
          64'h0E04AA3E7799C560
      },
      '{
          64'h1F5CA74561A0CBB6,
          64'h15CABDA6CA210045,
          64'h36C17818BD618CFE,
          64'h53E5E04FAE6F9FC5,
          64'h03B71CFB878362AC,
          64'hF4C8D8DE32A95861,
          64'h475DD582F56C8D74,
          64'hC2AACFC147401CE9,
          64'hFFBFD3A681CD779A,
          64'h2187FDC33003620A,
          64'h21237D9E481A16D0,
          64'h205F509B221120B3,
          64'h931F8E00E211CB1D
      },
      '{
          64'h7977C21CCF6AD539,
          64'h4941771D86E69EB6,
          64'h33459B51F9AA130E,
          64'h4DDA670143B3DCDD,
          64'hE8BA815BF0A87A4D,
          64'h083DDAEC42AA12AA,
          64'h973632C8EF59DEF7,
          64'h7FB85C53A5F9BC3D,
          64'h90A761AE64BB2ECD,
          64'h5D5283E473CA60CE,
          64'h2A543DF5E3E06F77,
          64'h4DF3875D1D613EB2,
          64'h6D16280FB2B2B389
      }
  };

  // Open-order set index of one bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OidSetWidthMax-1:0] oid_hash(input int unsigned bank,
                                                         input logic [IdWidth-1:0] id);
    logic [OidSetWidthMax-1:0] set;
    for (int j = 0; j < OidSetWidthMax; j++) begin
      set[j] = ^(id & OidHashMask[bank][j]);
    end
    return set;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Effective exponent of a class
  function automatic logic [KWidth-1:0] clamp_k(input logic [KWidth-1:0] k);
    if (k < KWidth'(KMin)) clamp_k = KWidth'(KMin);
    else if (k > KWidth'(KMax)) clamp_k = KWidth'(KMax);
    else clamp_k = k;
  endfunction

  // Share totals in carry-save form
  typedef struct packed {
    logic [ShareWidth-1:0] sum;
    logic [ShareWidth-1:0] carry;
  } pos_carry_save_t;

  // Negation of the two inverted released words
  localparam logic [ShareWidth-1:0] PosOpenCorrection = ShareWidth'(2);

  // Fold one row into sum and carry words, dropping the carry out of the top
  // bit because the totals wrap
  function automatic pos_carry_save_t pos_fold(input pos_carry_save_t words,
                                               input logic [ShareWidth-1:0] row);
    pos_carry_save_t folded;
    folded.sum   = words.sum ^ words.carry ^ row;
    folded.carry = ((words.sum & words.carry) | (words.sum & row) | (words.carry & row)) << 1;
    return folded;
  endfunction

  // Reduce rows to sum and carry words
  function automatic pos_carry_save_t pos_reduce(input logic [LegMax-1:0][ShareWidth-1:0] rows);
    pos_carry_save_t words;
    words.sum   = rows[0];
    words.carry = rows[1];
    for (int index = 2; index < LegMax; index++) begin
      words = pos_fold(words, rows[index]);
    end
    return words;
  endfunction

  // Reserved less released totals in carry-save form. The released words are
  // inverted, and PosOpenCorrection completes their negation.
  function automatic pos_carry_save_t pos_reduce_open(
      input logic [LegMax-1:0][ShareWidth-1:0] reserved,
      input logic [LegMax-1:0][ShareWidth-1:0] released);
    pos_carry_save_t reserved_words;
    pos_carry_save_t released_words;
    reserved_words = pos_reduce(reserved);
    released_words = pos_reduce(released);
    return pos_fold(pos_fold(reserved_words, ~released_words.sum), ~released_words.carry);
  endfunction

endpackage
