// Open-order lookup lemma

// The oid job proves these properties. The exposure job reads the same file with
// MRG_FV_OID_LEMMA_ASSUMED and takes them as assumptions.
`ifdef MRG_FV_OID_LEMMA_ASSUMED
`define MRG_FV_LEMMA assume
`else
`define MRG_FV_LEMMA assert
`endif

module mrg_fv_oid_lemma
  import mrg_pkg::*;
  import mrg_oid_pkg::*;
  import mrg_fv_oid_pkg::*;
#(
    parameter int unsigned Sets = 2,
    parameter int unsigned Accounts = 2,
    parameter int unsigned Instruments = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Open-order table
    input oid_order_t   [Sets-1:0][OidSlots-1:0] order_i,
    input oid_request_t [Sets-1:0][OidSlots-1:0] request_i,
    input oid_report_t  [Sets-1:0][OidSlots-1:0] report_i,

    input fv_oid_state_t state_i
);

  localparam int unsigned SetWidth = $clog2(Sets);
  localparam oid_set_t SetMask = oid_set_t'((1 << SetWidth) - 1);

  // A lookup in the commit stage was read before the writes of the last eight cycles
  localparam int unsigned Ages = OidLastStage;

  // Writes of the last cycles, youngest first, with the words they replaced
  typedef struct packed {
    oid_order_wr_t  order;
    logic           proposed;
    oid_report_wr_t report;
    oid_order_t     old_order;
    oid_request_t   old_request;
    oid_report_t    old_report;
  } write_t;

  typedef struct packed {
    oid_order_t   [OidSlots-1:0] order;
    oid_request_t [OidSlots-1:0] request;
    oid_report_t  [OidSlots-1:0] report;
  } slots_t;

  write_t write_now;
  write_t history_q[1:Ages];

  // Record this cycle's writes and the words they replace. The order write carries the
  // valid it would have had if the order were accepted.
  always_comb begin
    logic [SetWidth-1:0] order_set;
    logic [SetWidth-1:0] report_set;
    order_set = state_i.order_wr.set[SetWidth-1:0];
    report_set = state_i.report_wr.set[SetWidth-1:0];
    write_now.order = state_i.order_wr;
    write_now.proposed = state_i.ord_commit_valid && state_i.ord_res[state_i.accepted].wr.valid;
    write_now.report = state_i.report_wr;
    write_now.old_order = order_i[order_set][state_i.order_wr.slot];
    write_now.old_request = request_i[order_set][state_i.order_wr.slot];
    write_now.old_report = report_i[report_set][state_i.report_wr.slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= Ages; age++) history_q[age] <= '0;
    end else begin
      history_q[1] <= write_now;
      for (int age = 2; age <= Ages; age++) history_q[age] <= history_q[age-1];
    end
  end

  // The table as it stood before the writes of the last cycles, one age at a time
  typedef struct packed {
    oid_order_t   [Sets-1:0][OidSlots-1:0] order;
    oid_request_t [Sets-1:0][OidSlots-1:0] request;
    oid_report_t  [Sets-1:0][OidSlots-1:0] report;
  } table_t;

  table_t [Ages:0] prior;

  always_comb begin
    prior[0].order = order_i;
    prior[0].request = request_i;
    prior[0].report = report_i;
    for (int age = 1; age <= Ages; age++) begin
      prior[age] = prior[age-1];
      for (int set = 0; set < Sets; set++) begin
        for (int slot = 0; slot < OidSlots; slot++) begin
          if (history_q[age].report.valid && history_q[age].report.slot == oid_slot_t'(slot) &&
              32'(history_q[age].report.set[SetWidth-1:0]) == set) begin
            prior[age].report[set][slot] = history_q[age].old_report;
          end
          if (history_q[age].order.valid && history_q[age].order.slot == oid_slot_t'(slot) &&
              32'(history_q[age].order.set[SetWidth-1:0]) == set) begin
            prior[age].request[set][slot] = history_q[age].old_request;
            if (history_q[age].order.insert) prior[age].order[set][slot] = history_q[age].old_order;
          end
        end
      end
    end
  end

  // Candidate slots of a lookup before the writes of the given ages
  function automatic slots_t slots_before(input int unsigned ages, input oid_sets_t sets);
    slots_t slots;
    for (int slot = 0; slot < OidSlots; slot++) begin
      logic [SetWidth-1:0] set;
      set = sets[oid_bank(oid_slot_t'(slot))][SetWidth-1:0];
      slots.order[slot] = prior[ages].order[set][slot];
      slots.request[slot] = prior[ages].request[set][slot];
      slots.report[slot] = prior[ages].report[set][slot];
    end
    return slots;
  endfunction

  function automatic oid_view_t read_before(input int unsigned ages, input oid_sets_t sets,
                                            input logic [IdWidth-1:0] id);
    slots_t slots;
    slots = slots_before(ages, sets);
    return oid_view_read(slots.order, slots.request, slots.report, id);
  endfunction

  // Apply the writes since the read as the pipeline does, which holds back the order write
  // of the last cycle
  function automatic oid_view_t catch_up(input oid_view_t view, input int unsigned ages,
                                         input oid_sets_t sets, input logic [IdWidth-1:0] id);
    oid_view_t next;
    next = view;
    for (int age = Ages; age >= 1; age--) begin
      if (age <= ages) begin
        next = oid_apply_report(next, history_q[age].report, sets);
        if (age > 1) next = oid_apply_order(next, history_q[age].order, sets, id);
      end
    end
    return next;
  endfunction

  function automatic logic sets_of(input oid_sets_t sets, input logic [IdWidth-1:0] id);
    logic ok;
    ok = 1'b1;
    for (int bank = 0; bank < OidBanks; bank++) begin
      ok &= sets[bank] == (oid_hash(bank, id) & SetMask);
    end
    return ok;
  endfunction

  // Tables clear, nothing in flight
  logic pipes_empty;

  assign pipes_empty = state_i.ord.valid == '0 && state_i.rpt.valid == '0 &&
      !state_i.ord_commit_valid && !state_i.rpt_commit_valid && !state_i.res_valid;

  always_comb begin
    if (rst_n) begin
      a_idle :
      `MRG_FV_LEMMA (init_done || pipes_empty);
    end
  end

  // Writes keep their set, account and instrument in range
  for (genvar age = 1; age <= Ages; age++) begin : g_age
    always_comb begin
      if (rst_n) begin
        a_history_range :
        `MRG_FV_LEMMA ((!history_q[age].order.valid || (32'(history_q[age].order.set) < Sets &&
            (!history_q[age].order.insert || (32'(history_q[age].order.order.account) < Accounts &&
            32'(history_q[age].order.order.instrument) < Instruments)))) &&
            (!history_q[age].report.valid || 32'(history_q[age].report.set) < Sets) &&
            (init_done || (!history_q[age].order.valid && !history_q[age].report.valid)));
      end
    end
  end

  // Both lookup pipelines, with the view each lookup read kept alongside it
  for (genvar stream = 0; stream < 2; stream++) begin : g_stream
    fv_oid_pipe_t pipe;
    slots_t read_slots;
    oid_view_t [Ages+1:OidViewStage] read_q;

    assign pipe = (stream == 0) ? state_i.ord : state_i.rpt;
    assign read_slots = slots_before(1, pipe.sets[OidDataStage]);

    always_ff @(posedge clk) begin
      read_q[OidViewStage] <= oid_view_read(pipe.rd_order, pipe.rd_request,
                                                    pipe.rd_report, pipe.id[OidDataStage]);
      for (int stage = OidViewStage + 1; stage <= Ages + 1; stage++) begin
        read_q[stage] <= read_q[stage-1];
      end
    end

    for (genvar stage = OidReadStage; stage <= OidLastStage; stage++) begin : g_stage
      always_comb begin
        if (rst_n) begin
          a_sets :
          `MRG_FV_LEMMA (sets_of(pipe.sets[stage], pipe.id[stage]));
        end
      end
    end

    // Read data is the table before last cycle's writes
    always_comb begin
      if (rst_n) begin
        a_read :
        `MRG_FV_LEMMA (!pipe.valid[OidDataStage] || (pipe.rd_order == read_slots.order &&
            pipe.rd_request == read_slots.request && pipe.rd_report == read_slots.report));
      end
    end

    for (genvar stage = OidViewStage; stage <= OidLastStage; stage++) begin : g_view
      oid_view_t table_view;
      oid_view_t held_view;

      assign table_view = read_before(stage - 1, pipe.sets[stage], pipe.id[stage]);
      assign held_view = (stage == OidViewStage) ? read_q[stage] :
          catch_up(read_q[stage], stage - 1, pipe.sets[stage], pipe.id[stage]);

      // The view read is the table now with the writes since taken back
      always_comb begin
        if (rst_n) begin
          a_table :
          `MRG_FV_LEMMA (!pipe.valid[stage] || read_q[stage] == table_view);
        end
      end

      // The held view is the view read brought up to date as the pipeline does
      always_comb begin
        if (rst_n) begin
          a_view :
          `MRG_FV_LEMMA (!pipe.valid[stage] || pipe.view[stage] == held_view);
        end
      end
    end
  end

  // Orders keep the account and instrument in range
  for (genvar stage = OidReadStage; stage <= OidLastStage; stage++) begin : g_data
    always_comb begin
      if (rst_n) begin
        a_data_range :
        `MRG_FV_LEMMA (32'(state_i.ord_data[stage].account) < Accounts &&
            32'(state_i.ord_data[stage].instrument) < Instruments);
      end
    end
  end

  // Lookup summary for the exposure unit, the hit and live terms as read
  for (genvar stage = OidDataStage + 1; stage <= OidLookupOffset; stage++) begin : g_look
    oid_view_t read_view;
    oid_entry_t read_entry;

    assign read_view = g_stream[0].read_q[stage];
    assign read_entry = oid_entry(read_view.order, read_view.request, read_view.report);

    always_comb begin
      if (rst_n) begin
        a_look :
        `MRG_FV_LEMMA (state_i.look_valid[stage] == state_i.ord.valid[stage] &&
            (!state_i.ord.valid[stage] ||
            (state_i.look[stage].hit == read_view.hit &&
            state_i.look[stage].live_qty == read_entry.live.qty &&
            state_i.look[stage].live_unit == read_entry.live.unit_notional)));
      end
    end
  end

  // Commit stage: the lookups of the cycle before, as the commit received them
  logic ord_valid_q;
  logic rpt_valid_q;
  logic res_valid_q;
  logic [IdWidth-1:0] ord_id_q;
  logic [IdWidth-1:0] rpt_id_q;
  oid_sets_t ord_sets_q;
  oid_sets_t rpt_sets_q;
  ord_iss_t ord_data_q;
  rpt_iss_t rpt_data_q;
  logic [UnitWidth-1:0] unit_q;
  logic [TickWidth-1:0] tick_q;
  logic [SecWidth-1:0] security_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid_q <= 1'b0;
      rpt_valid_q <= 1'b0;
      res_valid_q <= 1'b0;
    end else begin
      ord_valid_q <= state_i.ord.valid[OidLastStage];
      rpt_valid_q <= state_i.rpt.valid[OidLastStage];
      res_valid_q <= state_i.rpt_commit_valid;
    end
  end

  always_ff @(posedge clk) begin
    ord_id_q <= state_i.ord.id[OidLastStage];
    rpt_id_q <= state_i.rpt.id[OidLastStage];
    ord_sets_q <= state_i.ord.sets[OidLastStage];
    rpt_sets_q <= state_i.rpt.sets[OidLastStage];
    ord_data_q <= state_i.ord_data[OidLastStage];
    rpt_data_q <= state_i.rpt_data;
    unit_q <= state_i.unit;
    tick_q <= state_i.tick;
    security_q <= state_i.security;
  end

  // Evaluate both lookups for either outcome of last cycle's order commit
  oid_view_t ord_base;
  oid_view_t rpt_base;
  oid_order_res_t ord_expected[2];
  oid_report_res_t rpt_expected[2];

  assign ord_base = catch_up(g_stream[0].read_q[Ages+1], Ages, ord_sets_q, ord_id_q);
  assign rpt_base = catch_up(g_stream[1].read_q[Ages+1], Ages, rpt_sets_q, rpt_id_q);

  always_comb begin
    oid_order_wr_t order_wr;
    oid_view_t view;
    terms_t terms;

    terms.qty = ord_data_q.qty;
    terms.unit_notional = unit_q;
    for (int accepted = 0; accepted < 2; accepted++) begin
      order_wr = history_q[1].order;
      order_wr.valid = history_q[1].proposed && (accepted != 0);

      view = oid_apply_order(rpt_base, order_wr, rpt_sets_q, rpt_id_q);
      rpt_expected[accepted] = oid_report_eval(view, rpt_sets_q, rpt_valid_q, rpt_data_q.rtype,
                                               rpt_data_q.rej_kind, rpt_data_q.price,
                                               rpt_data_q.qty);

      view = oid_apply_order(ord_base, order_wr, ord_sets_q, ord_id_q);
      view = oid_apply_report(view, rpt_expected[accepted].wr, ord_sets_q);
      ord_expected[accepted] = oid_order_eval(
          view, ord_sets_q, ord_valid_q, ord_data_q.kind, ord_data_q.sell, ord_data_q.account,
          ord_data_q.instrument, ord_id_q, terms, tick_q, 1'b0, security_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_commit_valid :
      `MRG_FV_LEMMA (state_i.ord_commit_valid == ord_valid_q &&
          state_i.rpt_commit_valid == rpt_valid_q &&
          state_i.res_valid == res_valid_q && state_i.accepted == history_q[1].order.valid);
    end
  end

  for (genvar accepted = 0; accepted < 2; accepted++) begin : g_outcome
    always_comb begin
      if (rst_n) begin
        a_order_result :
        `MRG_FV_LEMMA (!state_i.ord_commit_valid ||
            state_i.ord_res[accepted] == ord_expected[accepted]);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_report_result :
        `MRG_FV_LEMMA (!state_i.rpt_commit_valid ||
            state_i.rpt_res[accepted] == rpt_expected[accepted]);
      end
    end
  end

  // The registered report result is the one chosen by the commit's outcome
  oid_rpt_res_t res_expected_q;

  always_ff @(posedge clk) res_expected_q <= rpt_expected[state_i.accepted].res;

  always_comb begin
    if (rst_n) begin
      a_result :
      `MRG_FV_LEMMA (!state_i.res_valid || state_i.res == res_expected_q);
    end
  end

  // The commit's own copies of the last two cycles of writes. Their data registers have no
  // reset, so only valid writes are compared.
  function automatic logic same_order(input oid_order_wr_t a, input oid_order_wr_t b);
    return a.valid == b.valid && (!a.valid || a == b);
  endfunction

  function automatic logic same_report(input oid_report_wr_t a, input oid_report_wr_t b);
    return a.valid == b.valid && (!a.valid || a == b);
  endfunction

  always_comb begin
    if (rst_n) begin
      a_write_copies :
      `MRG_FV_LEMMA (same_order(state_i.order_wr_q1, history_q[1].order) &&
          same_order(state_i.order_wr_q2, history_q[2].order) &&
          same_report(state_i.report_wr_q1, history_q[1].report) &&
          same_report(state_i.report_wr_q2, history_q[2].report));
    end
  end

endmodule

`undef MRG_FV_LEMMA
