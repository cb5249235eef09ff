// Self-trade formal sizes and level functions

package mrg_fv_stp_pkg;

  import mrg_pkg::*;

  // Two instruments, two accounts, four groups and the smallest open-order table
  localparam mrg_cfg_t FvStpCfg = '{
      ord_lanes: 1,
      rpt_lanes: 1,
      md_lanes: 1,
      instruments: 2,
      accounts: 2,
      open_orders: 8,
      oid_sets: 2,
      sessions: 2,
      classes: 16,
      leg_records: 2,
      securities: 2,
      stp_groups: 4
  };

  localparam int unsigned FvStpInstruments = FvStpCfg.instruments;
  localparam int unsigned FvStpGroupBits = $clog2(FvStpCfg.stp_groups);

  // Prices of two bits give every order of three levels on one side
  localparam int unsigned FvStpPriceBits = 2;

  // A removal that arrives in R + 10 is written to the level table at the end of R + 17, so
  // the table misses the removals of the last seven cycles
  localparam int unsigned FvStpStoreLag = RptVisible + 1 - RptResultOffset;

  // Tag of a level as the wrapper keeps it
  typedef struct packed {
    logic [FvStpGroupBits-1:0] group;
    logic                      sell;
    logic [FvStpPriceBits-1:0] price;
  } fv_stp_tag_t;

  // Level slot k of bank b and slot s
  function automatic int unsigned fv_stp_slot(input logic [StpBankWidth-1:0] bank,
                                              input logic [StpSlotWidth-1:0] slot);
    return 32'(bank) * StpBankSlots + 32'(slot);
  endfunction

  // A buy at or above a sell of the same group crosses it
  function automatic logic fv_stp_cross(input logic [StpGroupWidthMax-1:0] group_a,
                                        input logic sell_a, input logic [PriceWidth-1:0] price_a,
                                        input logic [StpGroupWidthMax-1:0] group_b,
                                        input logic sell_b, input logic [PriceWidth-1:0] price_b);
    if (group_a != group_b || sell_a == sell_b) return 1'b0;
    return sell_a ? price_b >= price_a : price_a >= price_b;
  endfunction

  // Two live slots of one row that cross, the slot being free at a live count of zero
  function automatic logic fv_stp_row_cross(input stp_level_t [StpSlots-1:0] row);
    logic found;
    found = 1'b0;
    for (int first = 0; first < StpSlots; first++) begin
      for (int second = first + 1; second < StpSlots; second++) begin
        if (row[first].live != '0 && row[second].live != '0 && fv_stp_cross(
                row[first].group,
                row[first].sell,
                row[first].price,
                row[second].group,
                row[second].sell,
                row[second].price
            )) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Legs of one unit on one instrument and opposite sides that cross, as the lane part
  // flags them
  function automatic logic fv_stp_legs_cross(input stp_lane_t lane);
    logic found;
    found = 1'b0;
    for (int first = 0; first < LegMax; first++) begin
      for (int second = first + 1; second < LegMax; second++) begin
        if (lane.valid[first] && lane.valid[second] &&
            lane.legs[first].instrument == lane.legs[second].instrument &&
            fv_stp_cross(
                '0,
                lane.legs[first].sell,
                lane.legs[first].price,
                '0,
                lane.legs[second].sell,
                lane.legs[second].price
            )) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

endpackage
