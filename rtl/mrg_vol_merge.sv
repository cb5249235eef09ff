// Market-data merge and re-band sweep

module mrg_vol_merge
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    localparam int unsigned M = CFG.md_lanes,
    localparam int unsigned SweepWidth = $clog2(CFG.instruments + 1)
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic       [M-1:0]                 msg_valid_i,
    input logic       [M-1:0]                 msg_trade_i,
    input logic       [M-1:0][InstrWidth-1:0] msg_instrument_i,
    input logic       [M-1:0][PriceWidth-1:0] msg_price_i,
    input logic       [M-1:0]                 msg_status_i,
    input md_status_t [M-1:0]                 msg_fields_i,

    input  logic sweep_trigger_i,
    output logic sweep_busy_o,

    output logic                        op_valid_o,
    output logic                        op_update_o,
    output logic                        op_trade_o,
    output logic       [InstrWidth-1:0] op_instrument_o,
    output logic       [PriceWidth-1:0] op_price_o,
    output logic                        op_status_o,
    output md_status_t                  op_fields_o
);

  typedef struct packed {
    logic                  trade;
    logic                  status;
    logic [InstrWidth-1:0] instrument;
    logic [PriceWidth-1:0] price;
    md_status_t            fields;
  } payload_t;

  typedef struct packed {
    logic     valid;
    payload_t payload;
  } update_t;

  if (M > 2) begin : g_lane_check
    $error("mrg_vol_merge: at most two market-data lanes, the hold register takes one");
  end

  // Pick the held update first, then the lanes in index order
  logic     hold_valid_q;
  logic     merged_valid_q;
  payload_t hold_payload_q;
  payload_t merged_payload_q;
  update_t  hold_q;
  update_t  merged_q;
  update_t  take;
  update_t  hold_next;
  logic     hold_overflow;

  always_comb begin
    take          = hold_q;
    hold_next     = '0;
    hold_overflow = 1'b0;
    for (int unsigned lane = 0; lane < M; lane++) begin
      update_t arrival;
      arrival.valid              = msg_valid_i[lane];
      arrival.payload.trade      = msg_trade_i[lane];
      arrival.payload.instrument = msg_instrument_i[lane];
      arrival.payload.price      = msg_price_i[lane];
      arrival.payload.status     = msg_status_i[lane];
      arrival.payload.fields     = msg_fields_i[lane];
      if (arrival.valid) begin
        if (!take.valid) begin
          take = arrival;
        end else if (!hold_next.valid) begin
          hold_next = arrival;
        end else begin
          hold_overflow = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q   <= 1'b0;
      merged_valid_q <= 1'b0;
    end else begin
      hold_valid_q   <= hold_next.valid;
      merged_valid_q <= take.valid;
    end
  end

  always_ff @(posedge clk) begin
    hold_payload_q   <= hold_next.payload;
    merged_payload_q <= take.payload;
  end

  assign hold_q.valid     = hold_valid_q;
  assign hold_q.payload   = hold_payload_q;
  assign merged_q.valid   = merged_valid_q;
  assign merged_q.payload = merged_payload_q;

  // Sweep position and remaining count
  logic                  trigger_q;
  logic [SweepWidth-1:0] remaining_q;
  logic [InstrWidth-1:0] position_q;
  logic                  sweep_take;

  assign sweep_take = !merged_q.valid && (remaining_q != '0);

  // Load the count at the end of W + 2, one cycle after the strobe, so the sweep may take W + 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_q   <= 1'b0;
      remaining_q <= '0;
      position_q  <= '0;
    end else begin
      trigger_q <= sweep_trigger_i;
      if (trigger_q) begin
        remaining_q <= SweepWidth'(CFG.instruments);
      end else if (sweep_take) begin
        remaining_q <= remaining_q - 1'b1;
      end
      if (sweep_take) begin
        if (32'(position_q) == CFG.instruments - 1) begin
          position_q <= '0;
        end else begin
          position_q <= position_q + 1'b1;
        end
      end
    end
  end

  assign sweep_busy_o    = remaining_q != '0;

  // Operation in its merge cycle
  assign op_valid_o      = merged_q.valid || sweep_take;
  assign op_update_o     = merged_q.valid;
  assign op_trade_o      = merged_q.valid && merged_q.payload.trade;
  assign op_instrument_o = merged_q.valid ? merged_q.payload.instrument : position_q;
  assign op_price_o      = merged_q.payload.price;
  assign op_status_o     = merged_q.valid && merged_q.payload.status;
  assign op_fields_o     = merged_q.payload.fields;

`ifndef SYNTHESIS
  // Never more than one update waiting
  assert property (@(posedge clk) disable iff (!rst_n) !hold_overflow)
  else $error("mrg_vol_merge: hold register overflow");

  // An update waits at most one cycle, so the merge never stalls a lane
  assert property (@(posedge clk) disable iff (!rst_n) hold_q.valid |-> !hold_next.valid)
  else $error("mrg_vol_merge: update held two cycles");

  // Sweep state in range
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(position_q) < CFG.instruments && 32'(remaining_q) <= CFG.instruments)
  else $error("mrg_vol_merge: sweep state out of range");

  // Sweep takes only idle slots
  logic sweep_held;

  assign sweep_held = merged_q.valid && (remaining_q != '0) && !trigger_q;

  assert property (@(posedge clk) disable iff (!rst_n) sweep_held |=> $stable(remaining_q))
  else $error("mrg_vol_merge: sweep advanced under an update");

  // A merged message is a trade, a quote or a status, and a sweep operation none of them
  assert property (@(posedge clk) disable iff (!rst_n) !(op_trade_o && op_status_o))
  else $error("mrg_vol_merge: operation both trade and status");

  assert property (@(posedge clk) disable iff (!rst_n) op_status_o |-> op_update_o)
  else $error("mrg_vol_merge: status outside a merged message");

  // Control outputs known out of reset
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({op_valid_o, sweep_busy_o, op_update_o, op_trade_o, op_status_o}))
  else $error("mrg_vol_merge: unknown operation valid");
`endif

endmodule
