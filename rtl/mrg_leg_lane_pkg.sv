// Types of the bank read port of the mrg_leg lane part
//
// At a group commit in C, the shared part of mrg_leg writes the leg record's order half.
// Legs 0 to n - 2 come from the bank of the issuing lane, which the shared part reads in C
// through this port: the request names the bank that mrg_dec carried from the unit strobe
// to the commit, and the response is combinational in the same cycle.

package mrg_leg_lane_pkg;
  import mrg_pkg::*;

  // Held legs per bank: legs 0 to n - 2 of a group of at most LegMax legs
  localparam int unsigned HeldMax = LegMax - 1;

  // Bank read request, to the lane part of the issuing lane in C
  typedef struct packed {logic bank;} leg_bank_req_t;

  // Bank read response, in the same cycle. Entry j is held leg j, valid for j < n - 1.
  typedef struct packed {leg_terms_t [HeldMax-1:0] legs;} leg_bank_rsp_t;

  // Group commit request from mrg_dec in C, before it is routed to the issuing lane
  typedef struct packed {
    logic [LaneWidth-1:0] lane;
    leg_bank_req_t        req;
  } leg_bank_rd_t;

endpackage
