// Report lane merge

module mrg_exec_merge
  import mrg_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter type rpt_t = rpt_iss_t
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0] in_valid_i,
    input rpt_t [LANES-1:0] in_i,

    output logic out_valid_o,
    output rpt_t out_o
);

  localparam int unsigned QueueDepth = LANES;
  localparam int unsigned ListDepth = QueueDepth + LANES;
  localparam int unsigned SlotCountWidth = $clog2(ListDepth + 1);
  localparam int unsigned LaneIndexWidth = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned AgeWidth = 3;
  localparam int unsigned MaxWait = 3;

  typedef struct packed {
    rpt_t                      rpt;
    logic [LaneIndexWidth-1:0] lane;
    logic [AgeWidth-1:0]       age;
  } entry_t;

  entry_t                      queue_q    [QueueDepth];
  logic   [SlotCountWidth-1:0] count_q;
  logic   [SlotCountWidth-1:0] rank       [     LANES];
  logic   [SlotCountWidth-1:0] total;
  entry_t                      list       [ ListDepth];
  logic   [LaneIndexWidth-1:0] out_lane_q;
  logic   [      AgeWidth-1:0] out_age_q;

  // Rank arrivals in lane order
  always_comb begin
    total = count_q;
    for (int lane = 0; lane < LANES; lane++) begin
      rank[lane] = total;
      total      = total + SlotCountWidth'(in_valid_i[lane]);
    end
  end

  // Line up queued reports, then arrivals
  always_comb begin
    for (int slot = 0; slot < ListDepth; slot++) begin
      list[slot] = '0;
    end

    for (int slot = 0; slot < QueueDepth; slot++) begin
      list[slot] = queue_q[slot];
    end

    for (int slot = 0; slot < ListDepth; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_valid_i[lane] && (rank[lane] == SlotCountWidth'(slot))) begin
          list[slot].rpt  = in_i[lane];
          list[slot].lane = LaneIndexWidth'(lane);
          list[slot].age  = '0;
        end
      end
    end
  end

  // Pop the oldest and keep the rest in order. The queue never holds more than LANES - 1
  // reports, because a lane ends a well-formed report at most once every four cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= total != '0;
      count_q     <= (total != '0) ? total - 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_o      <= list[0].rpt;
    out_lane_q <= list[0].lane;
    out_age_q  <= list[0].age;

    for (int slot = 0; slot < QueueDepth; slot++) begin
      queue_q[slot]     <= list[slot+1];
      queue_q[slot].age <= list[slot+1].age + 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [              31:0] cycle_q;
  logic [              31:0] out_arrival;
  logic                      last_seen_q;
  logic [              31:0] last_arrival_q;
  logic [LaneIndexWidth-1:0] last_lane_q;

  // Track arrival cycles of merged reports
  assign out_arrival = cycle_q - RptMergeEntry - 32'(out_age_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q        <= '0;
      last_seen_q    <= 1'b0;
      last_arrival_q <= '0;
      last_lane_q    <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (out_valid_o) begin
        last_seen_q    <= 1'b1;
        last_arrival_q <= out_arrival;
        last_lane_q    <= out_lane_q;
      end
    end
  end

  // Check merge order, wait bound and queue depth
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o |-> out_age_q <= AgeWidth'(MaxWait))
  else $error("report waited more than %0d cycles in the merge", MaxWait);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && last_seen_q |-> (out_arrival > last_arrival_q) ||
      ((out_arrival == last_arrival_q) && (out_lane_q > last_lane_q)))
  else $error("reports merged out of arrival order");

  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |=> out_valid_o)
  else $error("merge idle with reports queued");

  assert property (@(posedge clk) disable iff (!rst_n) total <= SlotCountWidth'(QueueDepth + 1))
  else $error("merge queue overflow");
`endif

endmodule
