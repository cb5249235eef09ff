// Open-order lookup pipeline

module mrg_oid_pipe
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type data_t = ord_iss_t,
    localparam int unsigned SetWidth = $clog2(CFG.oid_sets)
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Stage 0
    input logic                valid_i,
    input logic  [IdWidth-1:0] id_i,
    input data_t               data_i,

    // Table read in stage 1, data in stage 2
    output logic                        rd_en_o,
    output oid_sets_t                   rd_sets_o,
    input  oid_order_t   [OidSlots-1:0] rd_order_i,
    input  oid_request_t [OidSlots-1:0] rd_request_i,
    input  oid_report_t  [OidSlots-1:0] rd_report_i,

    // Commits of this cycle and the two before
    input oid_report_wr_t report_wr_i,
    input oid_report_wr_t report_wr_q1_i,
    input oid_report_wr_t report_wr_q2_i,
    input oid_order_wr_t  order_wr_q1_i,
    input oid_order_wr_t  order_wr_q2_i,

    // Stage 2, the table as read
    output logic      read_valid_o,
    output oid_view_t read_view_o,

    // View stage, caught up with every commit before this cycle's order commit
    output logic                    caught_valid_o,
    output logic      [IdWidth-1:0] caught_id_o,
    output oid_view_t               caught_view_o,

    // Last stage, the view still lacks the order commit of the cycle before
    output logic                    valid_o,
    output logic      [IdWidth-1:0] id_o,
    output oid_sets_t               sets_o,
    output data_t                   data_o,
    output oid_view_t               view_o
);

  localparam oid_set_t SetMask = oid_set_t'((1 << SetWidth) - 1);

  logic                    valid_q[OidReadStage:OidLastStage];
  logic      [IdWidth-1:0] id_q   [OidReadStage:OidLastStage];
  oid_sets_t               sets_q [OidReadStage:OidLastStage];
  data_t                   data_q [OidReadStage:OidLastStage];
  oid_view_t               view_q [OidViewStage:OidLastStage];

  oid_sets_t               sets;

  // Hash the ID into one set per bank
  always_comb begin
    for (int bank = 0; bank < OidBanks; bank++) begin
      sets[bank] = oid_hash(bank, id_i) & SetMask;
    end
  end

  // Advance the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = OidReadStage; stage <= OidLastStage; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[OidReadStage] <= valid_i;
      for (int stage = OidReadStage + 1; stage <= OidLastStage; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    id_q[OidReadStage]   <= id_i;
    sets_q[OidReadStage] <= sets;
    data_q[OidReadStage] <= data_i;
    for (int stage = OidReadStage + 1; stage <= OidLastStage; stage++) begin
      id_q[stage]   <= id_q[stage-1];
      sets_q[stage] <= sets_q[stage-1];
      data_q[stage] <= data_q[stage-1];
    end
  end

  // Read every bank's candidate set
  assign rd_en_o = valid_q[OidReadStage];
  assign rd_sets_o = sets_q[OidReadStage];

  // Compare the sixteen candidates
  assign read_valid_o = valid_q[OidDataStage];
  assign read_view_o = oid_view_read(rd_order_i, rd_request_i, rd_report_i, id_q[OidDataStage]);

  // Bring each view up to date with the commits made since its read
  oid_view_t view_next[OidViewStage+1:OidLastStage];

  always_comb begin
    oid_view_t view;

    // Catch up on the two cycles of commits that the read missed
    view = view_q[OidViewStage];
    view = oid_apply_report(view, report_wr_q2_i, sets_q[OidViewStage]);
    view = oid_apply_order(view, order_wr_q2_i, sets_q[OidViewStage], id_q[OidViewStage]);
    view = oid_apply_report(view, report_wr_q1_i, sets_q[OidViewStage]);
    view = oid_apply_order(view, order_wr_q1_i, sets_q[OidViewStage], id_q[OidViewStage]);
    view_next[OidViewStage+1] = oid_apply_report(view, report_wr_i, sets_q[OidViewStage]);

    // Apply each order commit a cycle late, so that its accept stays off these registers
    for (int stage = OidViewStage + 1; stage < OidLastStage; stage++) begin
      view = oid_apply_order(view_q[stage], order_wr_q1_i, sets_q[stage], id_q[stage]);
      view_next[stage+1] = oid_apply_report(view, report_wr_i, sets_q[stage]);
    end
  end

  always_ff @(posedge clk) begin
    view_q[OidViewStage] <= read_view_o;
    for (int stage = OidViewStage + 1; stage <= OidLastStage; stage++) begin
      view_q[stage] <= view_next[stage];
    end
  end

  // Hand the caught-up view stage to the leg table
  assign caught_valid_o = valid_q[OidViewStage];
  assign caught_id_o = id_q[OidViewStage];
  assign caught_view_o = view_next[OidViewStage+1];

  // Hand the last stage to the commit
  assign valid_o = valid_q[OidLastStage];
  assign id_o = id_q[OidLastStage];
  assign sets_o = sets_q[OidLastStage];
  assign data_o = data_q[OidLastStage];
  assign view_o = view_q[OidLastStage];

`ifndef SYNTHESIS
  logic [OidSlots-1:0] read_match;

  always_comb begin
    for (int slot = 0; slot < OidSlots; slot++) begin
      read_match[slot] = !read_view_o.free[slot] && (rd_order_i[slot].id == id_q[OidDataStage]);
    end
  end

  // At most one open entry per ID among the candidates
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_o |-> $onehot0(read_match))
  else $error("mrg_oid_pipe: ID open in more than one candidate slot");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_i))
  else $error("mrg_oid_pipe: unknown valid");
`endif

endmodule
