// Open-order commit stage

module mrg_oid_commit
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The commit stage has no build-dependent size, the record is kept for a uniform interface.
    parameter mrg_cfg_t CFG = CFG_SMALL,
    // verilator lint_on UNUSEDPARAM
    parameter type iss_t = ord_iss_t,
    parameter type rpt_t = rpt_iss_t,
    parameter type rpt_res_t = oid_rpt_res_t,
    parameter type alloc_t = leg_alloc_t,
    parameter type order_rec_t = leg_order_wr_t,
    parameter type rec_rsp_t = leg_rpt_rsp_t,
    parameter type rec_wr_t = leg_report_wr_t,
    parameter type grp_res_t = grp_rpt_res_t,
    parameter type stp_commit_t = mrg_pkg::stp_commit_t,
    parameter type stp_amt_t = mrg_pkg::stp_amt_t
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Order in its last stage before commit
    input logic                      ord_valid_i,
    input logic      [  IdWidth-1:0] ord_id_i,
    input oid_sets_t                 ord_sets_i,
    // verilator lint_off UNUSEDSIGNAL
    // The entry keeps only the kind, side, account, instrument, quantity and ID.
    input iss_t                      ord_iss_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [UnitWidth-1:0] ord_unit_i,
    input logic      [TickWidth-1:0] ord_tick_i,
    input logic      [ SecWidth-1:0] ord_security_i,
    input oid_view_t                 ord_view_i,
    input logic                      ord_group_i,

    // Free record and order half of the group in its commit
    input alloc_t     leg_alloc_i,
    input order_rec_t leg_order_i,

    // Report in its last stage before commit
    input logic                        rpt_valid_i,
    input logic      [    IdWidth-1:0] rpt_id_i,
    input oid_sets_t                   rpt_sets_i,
    // verilator lint_off UNUSEDSIGNAL
    // The ID was taken by the lookup.
    input rpt_t                        rpt_i,
    // verilator lint_on UNUSEDSIGNAL
    input oid_view_t                   rpt_view_i,
    input logic      [RptLegWidth-1:0] rpt_leg_i,
    input rec_rsp_t                    leg_rsp_i,

    // Order commit
    output logic        [ReasonWidth-1:0] reason_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_accept_i,
    // verilator lint_off UNUSEDSIGNAL
    // The entry takes only leg 0, the legs of a group are recorded by the leg table.
    input  stp_commit_t                   stp_commit_i,
    // verilator lint_on UNUSEDSIGNAL

    // Writes of this cycle and the two before
    output oid_order_wr_t  order_wr_o,
    output oid_order_wr_t  order_wr_q1_o,
    output oid_order_wr_t  order_wr_q2_o,
    output oid_report_wr_t report_wr_o,
    output oid_report_wr_t report_wr_q1_o,
    output oid_report_wr_t report_wr_q2_o,

    // Report result
    output logic     rpt_res_valid_o,
    output rpt_res_t rpt_res_o,

    // Leg record write of the report commit, and the group releases beside the result
    output rec_wr_t  leg_wr_o,
    output grp_res_t grp_res_o,

    // Level references removed by the report
    output logic     stp_rel_valid_o,
    output stp_amt_t stp_rel_o
);

  // Commit stage registers, one result for each outcome of the commit before
  logic            ord_commit_valid_q;
  logic            ord_group_q;
  logic            ord_replace_q;
  logic            rpt_commit_valid_q;
  logic            accepted_q;
  oid_order_res_t  ord_res_q          [2];
  oid_report_res_t rpt_res_q          [2];
  stp_amt_t        stp_rel_q          [2];
  oid_order_res_t  ord_res;
  oid_report_res_t rpt_res;
  stp_amt_t        stp_rel;

  // Select by the accept of the commit before
  assign ord_res  = ord_res_q[accepted_q];
  assign rpt_res  = rpt_res_q[accepted_q];
  assign stp_rel  = stp_rel_q[accepted_q];

  assign reason_o = ord_commit_valid_q ? ord_res.reason : '0;

  // A group entry takes the head of the free list, a register, at its commit. A new order
  // takes its live reference and a replace its pending one from the level table in the same
  // cycle, and a group entry records none.
  oid_order_wr_t ord_wr;

  always_comb begin
    ord_wr = ord_res.wr;
    if (ord_group_q) ord_wr.order.terms.unit_notional = UnitWidth'(leg_alloc_i.head);
    if (ord_res.wr.insert && !ord_group_q) ord_wr.order.stp = stp_commit_i.legs[0];
    if (ord_replace_q) ord_wr.request.pend_stp = stp_commit_i.legs[0];
  end

  // Write an order only when accepted, a report whenever the entry expects it
  always_comb begin
    order_wr_o = ord_wr;
    order_wr_o.valid = ord_commit_valid_q && ord_wr.valid && commit_valid_i && commit_accept_i;
    report_wr_o = rpt_res.wr;
    report_wr_o.valid = rpt_commit_valid_q && rpt_res.wr.valid;
    leg_wr_o = rpt_res.leg_wr;
    leg_wr_o.valid = rpt_commit_valid_q && rpt_res.leg_wr.valid;
  end

  // Order write as it stands if the commit is accepted
  oid_order_wr_t order_wr_if_accepted;

  always_comb begin
    order_wr_if_accepted = ord_wr;
    order_wr_if_accepted.valid = ord_commit_valid_q && ord_wr.valid;
  end

  // Bring both views up to date, then add this cycle's report commit
  oid_view_t ord_seen;
  oid_view_t rpt_seen;
  oid_view_t ord_view;
  oid_view_t rpt_view;

  assign ord_seen = oid_apply_order(ord_view_i, order_wr_q1_o, ord_sets_i, ord_id_i);
  assign rpt_seen = oid_apply_order(rpt_view_i, order_wr_q1_o, rpt_sets_i, rpt_id_i);
  assign ord_view = oid_apply_report(ord_seen, report_wr_o, ord_sets_i);
  assign rpt_view = oid_apply_report(rpt_seen, report_wr_o, rpt_sets_i);

  // Evaluate the next commits for either outcome of this cycle's order commit. The accept
  // comes late in the cycle, so the commit cycle is left with a select and the write enables.
  oid_order_res_t  ord_res_next[2];
  oid_report_res_t rpt_res_next[2];
  stp_amt_t        stp_rel_next[2];
  terms_t          ord_terms;

  assign ord_terms.qty = ord_iss_i.qty;
  assign ord_terms.unit_notional = ord_unit_i;

  // Leg record of the report, with the leg write of this cycle's report commit
  leg_rpt_rsp_t rpt_record;
  leg_rpt_rsp_t rpt_record_fresh;
  logic         rpt_fresh_group;

  always_comb begin
    rpt_record = leg_rsp_i;
    if (leg_wr_o.valid && (leg_wr_o.index == oid_group_ref(rpt_seen.order).index)) begin
      rpt_record.fills = leg_wr_o.report.legs;
    end

    // A group accepted in this cycle under the report's ID has a record no report has touched
    rpt_fresh_group = order_wr_if_accepted.valid && ord_group_q &&
        (order_wr_if_accepted.order.id == rpt_id_i);
    rpt_record_fresh.order = leg_order_i.order;
    rpt_record_fresh.fills = oid_group_fresh(leg_order_i.order);
    rpt_record_fresh.leg_in_range = 32'(rpt_leg_i) < 32'(leg_order_i.order.count);
  end

  always_comb begin
    oid_order_wr_t order_wr;
    oid_view_t view;
    leg_rpt_rsp_t record;
    oid_report_res_t single_res;
    oid_report_res_t group_res;

    for (int accepted = 0; accepted < 2; accepted++) begin
      order_wr = order_wr_if_accepted;
      order_wr.valid = order_wr_if_accepted.valid && (accepted != 0);

      // The report sees this cycle's order commit
      view = oid_apply_order(rpt_view, order_wr, rpt_sets_i, rpt_id_i);
      record = ((accepted != 0) && rpt_fresh_group) ? rpt_record_fresh : rpt_record;
      single_res = oid_report_eval(view, rpt_sets_i, rpt_valid_i, rpt_i.rtype, rpt_i.rej_kind,
                                   rpt_i.price, rpt_i.qty);
      group_res = oid_group_report_eval(
        view,
        record,
        rpt_sets_i,
        rpt_valid_i,
        rpt_i.rtype,
        rpt_i.rej_kind,
        rpt_i.price,
        rpt_i.qty,
        rpt_leg_i
      );
      rpt_res_next[accepted] = (view.hit && oid_is_group(view.order)) ? group_res : single_res;

      // Carry the live reference into the report half and count what the report removes
      rpt_res_next[accepted].wr.report.live_stp = oid_report_live_stp(view, rpt_i.rtype);
      stp_rel_next[accepted] = oid_stp_removal(view, record, rpt_res_next[accepted]);

      // The order also sees the report that commits in its own cycle
      view = oid_apply_order(ord_view, order_wr, ord_sets_i, ord_id_i);
      view = oid_apply_report(view, rpt_res_next[accepted].wr, ord_sets_i);
      ord_res_next[accepted] = oid_order_eval(
        view,
        ord_sets_i,
        ord_valid_i,
        ord_iss_i.kind,
        ord_iss_i.sell,
        ord_iss_i.account,
        ord_iss_i.instrument,
        ord_id_i,
        ord_terms,
        ord_tick_i,
        ord_group_i,
        ord_security_i
      );
    end
  end

  // Move both streams into the commit stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_commit_valid_q <= 1'b0;
      ord_group_q <= 1'b0;
      ord_replace_q <= 1'b0;
      rpt_commit_valid_q <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      ord_commit_valid_q <= ord_valid_i;
      ord_group_q <= ord_valid_i && ord_group_i;
      ord_replace_q <= ord_valid_i && (ord_iss_i.kind == KIND_REPLACE);
      rpt_commit_valid_q <= rpt_valid_i;
      accepted_q <= order_wr_o.valid;
    end
  end

  always_ff @(posedge clk) begin
    ord_res_q <= ord_res_next;
    rpt_res_q <= rpt_res_next;
    stp_rel_q <= stp_rel_next;
  end

  // Keep the last two cycles of writes
  logic           order_wr_q1_valid;
  logic           order_wr_q2_valid;
  logic           report_wr_q1_valid;
  logic           report_wr_q2_valid;
  oid_order_wr_t  order_wr_q1;
  oid_order_wr_t  order_wr_q2;
  oid_report_wr_t report_wr_q1;
  oid_report_wr_t report_wr_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q1_valid  <= 1'b0;
      order_wr_q2_valid  <= 1'b0;
      report_wr_q1_valid <= 1'b0;
      report_wr_q2_valid <= 1'b0;
    end else begin
      order_wr_q1_valid  <= order_wr_o.valid;
      order_wr_q2_valid  <= order_wr_q1_valid;
      report_wr_q1_valid <= report_wr_o.valid;
      report_wr_q2_valid <= report_wr_q1_valid;
    end
  end

  always_ff @(posedge clk) begin
    order_wr_q1  <= order_wr_o;
    order_wr_q2  <= order_wr_q1;
    report_wr_q1 <= report_wr_o;
    report_wr_q2 <= report_wr_q1;
  end

  // Put the reset valid bits back into the writes
  always_comb begin
    order_wr_q1_o = order_wr_q1;
    order_wr_q1_o.valid = order_wr_q1_valid;
    order_wr_q2_o = order_wr_q2;
    order_wr_q2_o.valid = order_wr_q2_valid;
    report_wr_q1_o = report_wr_q1;
    report_wr_q1_o.valid = report_wr_q1_valid;
    report_wr_q2_o = report_wr_q2;
    report_wr_q2_o.valid = report_wr_q2_valid;
  end

  // Register the report result
  rpt_res_t rpt_result_q;
  grp_res_t grp_result_q;
  stp_amt_t stp_result_q;
  logic     rpt_res_valid_q;
  logic     stp_rel_valid_q;
  logic     stp_removes;

  always_comb begin
    stp_removes = 1'b0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      stp_removes |= stp_rel.banks[bank].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_res_valid_q <= 1'b0;
      stp_rel_valid_q <= 1'b0;
    end else begin
      rpt_res_valid_q <= rpt_commit_valid_q;
      stp_rel_valid_q <= rpt_commit_valid_q && stp_removes;
    end
  end

  always_ff @(posedge clk) begin
    rpt_result_q <= rpt_res.res;
    grp_result_q <= rpt_res.grp;
    stp_result_q <= stp_rel;
  end

  assign rpt_res_valid_o = rpt_res_valid_q;
  assign rpt_res_o = rpt_result_q;
  assign grp_res_o = grp_result_q;
  assign stp_rel_valid_o = stp_rel_valid_q;
  assign stp_rel_o = stp_result_q;

`ifndef SYNTHESIS
  localparam int unsigned HistoryDepth = OidLastStage - 1;

  // Writes of the cycles since the last-stage lookups were read, youngest first
  oid_order_wr_t  order_history [1:HistoryDepth];
  oid_report_wr_t report_history[1:HistoryDepth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= HistoryDepth; age++) begin
        order_history[age]  <= '0;
        report_history[age] <= '0;
      end
    end else begin
      order_history[1]  <= order_wr_o;
      report_history[1] <= report_wr_o;
      for (int age = 2; age <= HistoryDepth; age++) begin
        order_history[age]  <= order_history[age-1];
        report_history[age] <= report_history[age-1];
      end
    end
  end

  // Check a view against the youngest write to each of its candidate slots
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic forward_ok(input oid_view_t view, input oid_sets_t sets,
                                      input logic [IdWidth-1:0] id);
    // verilator lint_on UNUSEDSIGNAL
    logic ok;
    logic closed;
    int   order_age;
    int   insert_age;
    int   report_age;

    ok = 1'b1;
    for (int slot = 0; slot < OidSlots; slot++) begin
      order_age  = 0;
      insert_age = 0;
      report_age = 0;
      for (int age = HistoryDepth; age >= 1; age--) begin
        if (order_history[age].valid && (order_history[age].slot == oid_slot_t'(slot)) &&
            (order_history[age].set == sets[oid_bank(
                oid_slot_t'(slot)
            )])) begin
          order_age = age;
          if (order_history[age].insert) insert_age = age;
        end
        if (report_history[age].valid && (report_history[age].slot == oid_slot_t'(slot)) &&
            (report_history[age].set == sets[oid_bank(
                oid_slot_t'(slot)
            )])) begin
          report_age = age;
        end
      end
      // Within one cycle the report commit comes first
      closed = (report_age != 0) && report_history[report_age].report.closed;
      if ((insert_age != 0) && ((report_age == 0) || (insert_age <= report_age))) begin
        ok &= !view.free[slot];
        if (order_history[insert_age].order.id == id) begin
          ok &= view.hit && (view.slot == oid_slot_t'(slot));
        end
      end else if (report_age != 0) begin
        ok &= view.free[slot] == closed;
        if (closed) ok &= !(view.hit && (view.slot == oid_slot_t'(slot)));
      end
      if (view.hit && (view.slot == oid_slot_t'(slot))) begin
        if (order_age != 0) ok &= view.request == order_history[order_age].request;
        if (insert_age != 0) ok &= view.order == order_history[insert_age].order;
        if ((report_age != 0) && ((insert_age == 0) || (report_age < insert_age))) begin
          ok &= view.report == report_history[report_age].report;
        end
      end
    end
    return ok;
  endfunction

  logic ord_forward_ok;
  logic rpt_forward_ok;
  logic insert_onehot;

  assign ord_forward_ok = forward_ok(ord_seen, ord_sets_i, ord_id_i);
  assign rpt_forward_ok = forward_ok(rpt_seen, rpt_sets_i, rpt_id_i);
  assign insert_onehot  = $onehot(ord_res.insert_slots);

  // Forwarding picks the youngest write
  assert property (@(posedge clk) disable iff (!rst_n) ord_valid_i |-> ord_forward_ok)
  else $error("mrg_oid_commit: order view differs from the youngest writes");

  assert property (@(posedge clk) disable iff (!rst_n) rpt_valid_i |-> rpt_forward_ok)
  else $error("mrg_oid_commit: report view differs from the youngest writes");

  // One-hot insert way
  assert property (@(posedge clk) disable iff (!rst_n)
      order_wr_o.valid && order_wr_o.insert |-> insert_onehot)
  else $error("mrg_oid_commit: insert slot not one-hot");

  // A group takes a free record at its commit
  assert property (@(posedge clk) disable iff (!rst_n)
      order_wr_o.valid && ord_group_q |-> leg_alloc_i.valid && leg_order_i.valid &&
      (leg_order_i.index == leg_alloc_i.head.index))
  else $error("mrg_oid_commit: group accepted without a free record");

  // Commit strobes follow the issue
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid_i == ord_commit_valid_q)
  else $error("mrg_oid_commit: commit_valid_i out of step with the issue");

  // Total removal of one bank
  function automatic int unsigned bank_total(input stp_amt_t amounts, input int unsigned bank);
    int unsigned total;
    total = 0;
    for (int slot = 0; slot < StpBankSlots; slot++) begin
      total += 32'(amounts.banks[bank].amount[slot]);
    end
    return total;
  endfunction

  logic stp_banks_ok;
  logic stp_single_ok;
  logic stp_group_ok;

  always_comb begin
    int unsigned total;
    stp_banks_ok = 1'b1;
    stp_group_ok = 1'b1;
    total = 0;
    for (int bank = 0; bank < StpBanks; bank++) begin
      stp_banks_ok &= stp_rel.banks[bank].valid == (bank_total(stp_rel, bank) != 0);
      stp_group_ok &= bank_total(stp_rel, bank) <= 1;
      total += bank_total(stp_rel, bank);
    end
    stp_single_ok = total <= 2;
  end

  // References are removed only by an applied report, by the rules of its entry
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_commit_valid_q && stp_removes |-> rpt_res.res.outcome == RPT_OUT_APPLIED)
  else $error("mrg_oid_commit: references removed by a dropped report");

  assert property (@(posedge clk) disable iff (!rst_n) rpt_commit_valid_q |-> stp_banks_ok)
  else $error("mrg_oid_commit: bank valid without a removal, or a removal without valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_commit_valid_q && !rpt_res.grp.group |-> stp_single_ok)
  else $error("mrg_oid_commit: a single order removed more than its two terms");

  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_commit_valid_q && rpt_res.grp.group |-> stp_group_ok)
  else $error("mrg_oid_commit: a group removed more than one reference from a bank");

  // verilog_format: off
  // A cancel makes no reference
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid_i && commit_accept_i && $past(ord_valid_i && (ord_iss_i.kind == KIND_CANCEL))
      |-> !stp_commit_i.legs[0].held)
  else $error("mrg_oid_commit: reference held by a cancel");
  // verilog_format: on
`endif

  // Leg j of a group keeps its reference in bank j
  if (StpBanks < LegMax) begin : g_bank_check
    $error("mrg_oid_commit: fewer level banks than legs");
  end

endmodule
