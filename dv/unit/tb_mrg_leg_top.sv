// Multi-leg smoke test of the whole block, small build, with the checkers of dv/formal bound
//
// A directed bench with no dependence on dv/tb: it configures two instruments and one
// account over AXI4-Lite, sets their bands with one trade each, and sends on order lane 0
// a two-leg group, a message that waits behind it, a broken sequence, a group rejected for
// one leg's reason, a stray leg, a leg 0 with a bad count and a timeout. The lane takes the
// fourth beat of a message no earlier than Ap + 4k, the arrival is the tlast transfer, and
// every outcome must present its first beat in A + 20 + 4i with the data and reason the
// specification gives.
//
// The shared part of mrg_leg and the group paths of mrg_oid, mrg_thr and mrg_expo are not
// in this build yet, so an accepted group is checked only where they do not matter: both
// legs pass on wide limits, and every group here has a unique ID.

`timescale 1ns / 1ps

module tb_mrg_leg_top;
  import mrg_pkg::*;

  localparam mrg_cfg_t CFG = CFG_SMALL;
  localparam int unsigned Timeout = LegTimeoutReset;
  localparam int unsigned MaxCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  logic [0:0] ord_in_tvalid, ord_in_tready, ord_in_tlast;
  logic [0:0][63:0] ord_in_tdata;
  logic [0:0][7:0] ord_in_tkeep;
  logic [0:0] ord_out_tvalid, ord_out_tlast, rej_out_tvalid, rej_out_tlast;
  logic [0:0][63:0] ord_out_tdata, rej_out_tdata;
  logic [0:0][7:0] ord_out_tkeep, rej_out_tkeep;
  logic [0:0] rpt_in_tready, md_in_tready;
  logic [0:0] md_in_tvalid, md_in_tlast;
  logic [0:0][63:0] md_in_tdata;
  logic [15:0] awaddr, araddr;
  logic awvalid, awready, wvalid, wready, bvalid, arready, rvalid;
  logic [31:0] wdata, rdata;
  logic [1:0] bresp, rresp;

  mrg_top #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_in_tvalid (ord_in_tvalid),
      .ord_in_tready (ord_in_tready),
      .ord_in_tdata  (ord_in_tdata),
      .ord_in_tkeep  (ord_in_tkeep),
      .ord_in_tlast  (ord_in_tlast),
      .ord_out_tvalid(ord_out_tvalid),
      .ord_out_tready(1'b1),
      .ord_out_tdata (ord_out_tdata),
      .ord_out_tkeep (ord_out_tkeep),
      .ord_out_tlast (ord_out_tlast),
      .rej_out_tvalid(rej_out_tvalid),
      .rej_out_tready(1'b1),
      .rej_out_tdata (rej_out_tdata),
      .rej_out_tkeep (rej_out_tkeep),
      .rej_out_tlast (rej_out_tlast),
      .rpt_in_tvalid (1'b0),
      .rpt_in_tready (rpt_in_tready),
      .rpt_in_tdata  ('0),
      .rpt_in_tkeep  ('1),
      .rpt_in_tlast  (1'b0),
      .md_in_tvalid  (md_in_tvalid),
      .md_in_tready  (md_in_tready),
      .md_in_tdata   (md_in_tdata),
      .md_in_tkeep   ('1),
      .md_in_tlast   (md_in_tlast),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot ('0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  ('1),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr (araddr),
      .s_axil_arprot ('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .time_ns       (64'd0),
      .kill_i        (1'b0)
  );

  int unsigned cycle = 0;
  int unsigned errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------------------
  // Register writes, address and data together

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    bit aw_done = 0, w_done = 0;
    @(negedge clk);
    awaddr = 16'(addr);
    wdata = data;
    awvalid = 1;
    wvalid = 1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 0;
      if (w_done) wvalid = 0;
    end
    while (!bvalid) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic config_instrument(input int unsigned index, input int unsigned tick,
                                   input int unsigned max_qty);
    reg_write('h100, index);
    reg_write('h104, 1);
    reg_write('h108, tick);
    reg_write('h10C, max_qty);
    reg_write('h110, 0);
    reg_write('h114, 1 << 8);  // maximum notional 2^40
    reg_write('h118, 1);
  endtask

  task automatic config_account(input int unsigned index);
    reg_write('h200, index);
    for (int unsigned a = 'h208; a <= 'h224; a += 8) begin
      reg_write(a, 0);
      reg_write(a + 4, 1 << 18);  // 2^50
    end
    reg_write('h230, 1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Market data

  task automatic trade(input int unsigned instrument, input int unsigned price);
    logic [63:0] beats[4];
    beats[0] = {16'(instrument), 40'd0, 8'h30};
    beats[1] = {32'd1, 32'(price)};
    beats[2] = '0;
    beats[3] = '0;
    for (int b = 0; b < 4; b++) begin
      @(negedge clk);
      md_in_tvalid = 1;
      md_in_tdata = beats[b];
      md_in_tlast = b == 3;
      @(posedge clk);
      while (!md_in_tready) @(posedge clk);
    end
    @(negedge clk);
    md_in_tvalid = 0;
    md_in_tlast = 0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Order lane 0: messages, the expected lane sequence and the outcomes

  typedef logic [MsgWidth-1:0] raw_t;

  // One message with what the lane must do with it
  typedef struct {
    raw_t        raw;
    int unsigned pause_before;  // idle cycles before its first beat
    bit          held;          // held for its group
    int unsigned unit_k;        // outcomes of the unit it completes
    bit          timeout_after; // the group times out after it
    bit          accept;        // accept for each outcome of its unit
    int unsigned reason;
  } msg_plan_t;

  msg_plan_t plan[$];

  function automatic raw_t order(input logic [7:0] mtype, input bit sell, input int unsigned index,
                                 input int unsigned count, input int unsigned instrument,
                                 input int unsigned price, input int unsigned qty,
                                 input longint unsigned id);
    logic [63:0] b0;
    b0 = '0;
    b0[7:0] = mtype;
    b0[8] = sell;
    b0[10:9] = 2'(index);
    b0[13:11] = 3'(count);
    b0[23:16] = 8'd0;  // session 0
    b0[47:32] = 16'd0;  // account 0
    b0[63:48] = 16'(instrument);
    return {64'(id ^ 64'hABCD_0000), 64'(id), {32'(qty), 32'(price)}, b0};
  endfunction

  function automatic void add(input raw_t raw, input int unsigned pause_before, input bit held,
                              input int unsigned unit_k, input bit accept,
                              input int unsigned reason, input bit timeout_after = 0);
    msg_plan_t m;
    m.raw = raw;
    m.pause_before = pause_before;
    m.held = held;
    m.unit_k = unit_k;
    m.accept = accept;
    m.reason = reason;
    m.timeout_after = timeout_after;
    plan.push_back(m);
  endfunction

  // Expected output message
  typedef struct {
    raw_t        data;
    int unsigned first_beat;
  } out_exp_t;

  out_exp_t e;
  out_exp_t exp_ord[$];
  out_exp_t exp_rej[$];

  function automatic raw_t reject_of(input raw_t raw, input int unsigned reason);
    raw_t r = raw;
    if (raw[7:0] >= 1 && raw[7:0] <= 4) r[7:0] = 8'h80 | raw[7:0];
    else r[7:0] = 8'h80;
    r[31:24] = 8'(reason);
    return r;
  endfunction

  // Self-trade terms that lane 0 must give each unit: every leg of a checked new order,
  // replace or group, and a crossing for two legs on one instrument and opposite sides with
  // the buy at or above the sell. A sequence fault or a receive reason leaves no leg valid.
  stp_lane_t exp_stp[$];
  int unsigned stp_checked;
  int unsigned stp_crossings;

  function automatic stp_lane_t stp_of_unit(input int unsigned reason);
    stp_lane_t t = '0;
    if (reason == RSN_LEG_SEQUENCE || reason == RSN_FIELD) return t;
    foreach (unit_msgs[j]) begin
      raw_t raw;
      raw = plan[unit_msgs[j]].raw;
      if (raw[7:0] != 8'h01 && raw[7:0] != 8'h03 && raw[7:0] != 8'h04) return '0;
      t.valid[j] = 1'b1;
      t.legs[j].sell = raw[8];
      t.legs[j].instrument = raw[63:48];
      t.legs[j].price = raw[95:64];
    end
    for (int j = 0; j < LegMax; j++) begin
      for (int i = j + 1; i < LegMax; i++) begin
        if (t.valid[i] && t.valid[j] && t.legs[i].instrument == t.legs[j].instrument &&
            t.legs[i].sell != t.legs[j].sell &&
            (t.legs[j].sell ? t.legs[i].price >= t.legs[j].price :
                              t.legs[j].price >= t.legs[i].price))
          t.crossed = 1'b1;
      end
    end
    return t;
  endfunction

  // Lane model state: previous arrival and its k, messages of the open unit
  int unsigned prev_arrival;
  int unsigned prev_k;
  int unsigned unit_msgs[$];
  int unsigned arrivals[$];
  int unsigned units_done;

  function automatic void release_unit(input int unsigned a, input int unsigned k,
                                       input bit accept, input int unsigned reason);
    if (unit_msgs.size() != k) begin
      errors++;
      $error("bench: unit of %0d messages planned with k %0d", unit_msgs.size(), k);
    end
    exp_stp.push_back(stp_of_unit(reason));
    foreach (unit_msgs[i]) begin
      out_exp_t e;
      e.first_beat = a + PassLatency + 4 * i;
      e.data = accept ? plan[unit_msgs[i]].raw : reject_of(plan[unit_msgs[i]].raw, reason);
      if (accept) exp_ord.push_back(e);
      else exp_rej.push_back(e);
    end
    unit_msgs.delete();
    units_done++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driver and monitors, sampled at the edge that ends each cycle

  int unsigned beat_index;
  int unsigned msg_index;
  int unsigned pause_left;
  int unsigned timeout_at;
  bit          started;
  int unsigned fourth_waits;

  int unsigned out_beat[2];
  raw_t        out_data[2];
  int unsigned out_first[2];
  int unsigned outcomes_checked;

  always @(posedge clk) begin
    int unsigned a;
    msg_plan_t m;
    logic v;
    logic l;
    logic [63:0] d;
    bit wait_fourth;
    if (rst_n && started) begin
      // Expected tready: low with three beats taken until Ap + 4k, high otherwise, because
      // both outputs are always ready
      wait_fourth = beat_index == 3 && prev_arrival != 0 && cycle < prev_arrival + 4 * prev_k;
      if (wait_fourth) fourth_waits++;
      if (ord_in_tready[0] !== !wait_fourth)
        fail($sformatf("ord_in_tready %b with %0d beats taken, Ap %0d, k %0d", ord_in_tready[0],
                       beat_index, prev_arrival, prev_k));

      // A tlast transfer is the arrival
      if (ord_in_tvalid[0] && ord_in_tready[0] && ord_in_tlast[0]) begin
        a = cycle;
        m = plan[msg_index];
        arrivals.push_back(a);
        unit_msgs.push_back(msg_index);
        prev_arrival = a;
        if (m.held) begin
          prev_k = 1;
          if (m.timeout_after) timeout_at = a + Timeout;
        end else begin
          prev_k = m.unit_k;
          release_unit(a, m.unit_k, m.accept, m.reason);
        end
      end

      // The timeout expires when the count of cycles with tready high reaches the limit
      if (timeout_at != 0 && cycle == timeout_at) begin
        prev_arrival = cycle;
        prev_k = unit_msgs.size();
        release_unit(cycle, unit_msgs.size(), 0, RSN_LEG_SEQUENCE);
        timeout_at = 0;
      end

      // Outputs: stream 0 ord_out, stream 1 rej_out
      for (int s = 0; s < 2; s++) begin
        v = s == 0 ? ord_out_tvalid[0] : rej_out_tvalid[0];
        d = s == 0 ? ord_out_tdata[0] : rej_out_tdata[0];
        l = s == 0 ? ord_out_tlast[0] : rej_out_tlast[0];
        if (v) begin
          if (out_beat[s] == 0) out_first[s] = cycle;
          out_data[s][64*out_beat[s]+:64] = d;
          if (l != (out_beat[s] == 3)) fail("tlast not on the fourth beat");
          if (out_beat[s] == 3) begin
            if (s == 0 ? exp_ord.size() == 0 : exp_rej.size() == 0) begin
              fail($sformatf("unexpected message on output %0d: %h", s, out_data[s]));
            end else begin
              e = s == 0 ? exp_ord.pop_front() : exp_rej.pop_front();
              if (out_data[s] !== e.data)
                fail($sformatf("output %0d data %h, expected %h", s, out_data[s], e.data));
              if (out_first[s] != e.first_beat)
                fail($sformatf("output %0d first beat in %0d, expected %0d", s, out_first[s],
                               e.first_beat));
              outcomes_checked++;
            end
            out_beat[s] = 0;
          end else begin
            out_beat[s]++;
          end
        end
      end
    end
    // Advance the order driver after the monitor has read this cycle's transfer
    if (started && msg_index < plan.size()) begin
      if (pause_left != 0) begin
        pause_left--;
      end else if (ord_in_tvalid[0] && ord_in_tready[0]) begin
        if (beat_index == 3) begin
          beat_index = 0;
          msg_index++;
          if (msg_index < plan.size()) pause_left = plan[msg_index].pause_before;
        end else begin
          beat_index++;
        end
      end
    end
    cycle++;
  end

  // Self-trade terms of lane 0 in A + 4 of each unit
  always @(posedge clk) begin
    stp_lane_t got;
    stp_lane_t want;
    if (rst_n && u_dut.g_lane[0].u_leg_lane.pos_valid_o) begin
      got = u_dut.g_lane[0].u_leg_lane.stp_o;
      if (exp_stp.size() == 0) begin
        fail("self-trade terms for no unit");
      end else begin
        want = exp_stp.pop_front();
        if (got.valid !== want.valid || got.crossed !== want.crossed)
          fail($sformatf("self-trade legs %b cross %b, expected %b %b", got.valid, got.crossed,
                         want.valid, want.crossed));
        for (int j = 0; j < LegMax; j++) begin
          if (want.valid[j] && got.legs[j] !== want.legs[j])
            fail($sformatf("self-trade leg %0d %p, expected %p", j, got.legs[j], want.legs[j]));
        end
        stp_checked++;
        if (want.crossed) stp_crossings++;
      end
    end
  end

  // Order driver: beats back to back, advanced on tready
  always @(negedge clk) begin
    if (started && msg_index < plan.size()) begin
      if (pause_left != 0) begin
        ord_in_tvalid[0] = 0;
      end else begin
        ord_in_tvalid[0] = 1;
        ord_in_tdata[0] = plan[msg_index].raw[64*beat_index+:64];
        ord_in_tlast[0] = beat_index == 3;
      end
    end else begin
      ord_in_tvalid[0] = 0;
      ord_in_tlast[0] = 0;
    end
  end

  // ---------------------------------------------------------------------------------------

  initial begin
    ord_in_tvalid = 0;
    ord_in_tlast = 0;
    ord_in_tdata = '0;
    ord_in_tkeep = '1;
    md_in_tvalid = 0;
    md_in_tlast = 0;
    md_in_tdata = '0;
    awvalid = 0;
    wvalid = 0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    started = 0;
    prev_arrival = 0;
    prev_k = 1;
    timeout_at = 0;
    fourth_waits = 0;
    msg_index = 0;
    beat_index = 0;
    units_done = 0;
    outcomes_checked = 0;
    stp_checked = 0;
    stp_crossings = 0;
    out_beat = '{0, 0};

    #0.5 rst_n = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    while (!ord_in_tready[0]) @(negedge clk);

    config_instrument(1, 5, 10000);
    config_instrument(2, 7, 10000);
    config_account(0);
    trade(1, 1000);
    trade(2, 2000);
    repeat (100) @(negedge clk);

    // Two-leg group, accepted, and a new order right behind it, its fourth beat taken in A + 8
    add(order(8'h04, 0, 0, 2, 1, 1000, 10, 100), 0, 1, 0, 1, 0);
    add(order(8'h04, 1, 1, 2, 2, 2000, 20, 100), 0, 0, 2, 1, 0);
    add(order(8'h01, 0, 0, 0, 1, 1000, 5, 200), 0, 0, 1, 1, 0);
    // Broken sequence: leg 0 of three, then a new order, both LEG_SEQUENCE
    add(order(8'h04, 0, 0, 3, 1, 1000, 10, 300), 0, 1, 0, 0, RSN_LEG_SEQUENCE);
    add(order(8'h01, 0, 0, 0, 1, 1000, 10, 301), 0, 0, 2, 0, RSN_LEG_SEQUENCE);
    add(order(8'h01, 1, 0, 0, 2, 2000, 10, 302), 0, 0, 1, 1, 0);
    // Three-leg group with leg 1 over the maximum quantity: every leg MAX_QTY
    add(order(8'h04, 0, 0, 3, 1, 1000, 10, 400), 0, 1, 0, 0, RSN_MAX_QTY);
    add(order(8'h04, 1, 1, 3, 2, 2000, 20000, 400), 0, 1, 0, 0, RSN_MAX_QTY);
    add(order(8'h04, 0, 2, 3, 1, 1000, 30, 400), 0, 0, 3, 0, RSN_MAX_QTY);
    // A stray leg and a leg 0 with count 5
    add(order(8'h04, 0, 2, 3, 1, 1000, 10, 500), 0, 0, 1, 0, RSN_LEG_SEQUENCE);
    add(order(8'h04, 0, 0, 5, 1, 1000, 10, 501), 0, 0, 1, 0, RSN_FIELD);
    // A group that times out after leg 1, then a new order after the expiry
    add(order(8'h04, 0, 0, 3, 1, 1000, 10, 600), 3, 1, 0, 0, 0);
    add(order(8'h04, 1, 1, 3, 2, 2000, 10, 600), 0, 1, 0, 0, 0, 1);
    add(order(8'h01, 0, 0, 0, 1, 1000, 7, 601), Timeout + 20, 0, 1, 1, 0);
    // A four-leg group, accepted
    for (int j = 0; j < 4; j++) begin
      add(order(8'h04, j % 2, j, 4, 1 + j % 2, 1000 * (1 + j % 2), 10 + j, 700), 0, j < 3,
          j == 3 ? 4 : 0, 1, 0);
    end
    // Two legs on one instrument and opposite sides at one price cross each other, which an
    // account with no self-trade group may still send
    add(order(8'h04, 0, 0, 2, 1, 1000, 10, 800), 0, 1, 0, 1, 0);
    add(order(8'h04, 1, 1, 2, 1, 1000, 10, 800), 0, 0, 2, 1, 0);
    add(order(8'h02, 0, 0, 0, 1, 0, 0, 200), 0, 0, 1, 1, 0);

    pause_left = 0;
    started = 1;
    while (cycle < MaxCycles && (msg_index < plan.size() || exp_ord.size() != 0 ||
                                 exp_rej.size() != 0 || timeout_at != 0)) begin
      @(negedge clk);
    end
    repeat (40) @(negedge clk);

    $display("units %0d, outcomes checked %0d of %0d messages, %0d cycles before a fourth beat",
             units_done, outcomes_checked, plan.size(), fourth_waits);
    if (outcomes_checked != plan.size()) fail("not every message got its outcome");

    // Behind units of 2, 2, 3, 4 and 2 outcomes the next message waits 4(k - 1) cycles
    if (fourth_waits != 32) fail($sformatf("%0d cycles before a fourth beat, the plan gives 32",
                                           fourth_waits));
    $display("self-trade terms checked for %0d units, %0d of them crossing", stp_checked,
             stp_crossings);
    if (exp_stp.size() != 0 || stp_checked != units_done || stp_crossings != 1)
      fail("self-trade terms not given once for every unit");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
