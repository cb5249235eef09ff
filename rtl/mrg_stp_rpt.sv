// Self-trade level report stream and staged read

module mrg_stp_rpt
  import mrg_pkg::*;
#(
    parameter mrg_cfg_t CFG = CFG_SMALL,
    parameter type stp_amt_t = mrg_pkg::stp_amt_t,
    parameter type snap_req_t = stp_snap_req_t,
    parameter type snap_rsp_t = stp_snap_rsp_t,
    localparam int unsigned AddrWidth = (CFG.instruments > 1) ? $clog2(CFG.instruments) : 1,
    localparam int unsigned GroupWidth = (CFG.stp_groups > 1) ? $clog2(CFG.stp_groups) : 1,
    localparam int unsigned LiveWidth = $clog2(CFG.oid_sets * OidWays * OidBanks) + 2,
    localparam int unsigned SlotWidth = GroupWidth + 1 + PriceWidth + LiveWidth
) (
    input logic clk,
    // The assertions also read the reset in their disable condition.
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Table clear, read only by the checks
    // verilator lint_off UNUSEDSIGNAL
    input logic                 init_valid_i,
    input logic [AddrWidth-1:0] init_addr_i,
    // verilator lint_on UNUSEDSIGNAL

    // References removed by a report. Only the low bits of each instrument are used.
    input logic     rel_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input stp_amt_t rel_i,
    // verilator lint_on UNUSEDSIGNAL

    // Report copy of each bank, read by the read-modify-write
    output logic [StpBanks-1:0]                                  removed_rd_en_o,
    output logic [StpBanks-1:0][   AddrWidth-1:0]                removed_rd_addr_o,
    input  logic [StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_rd_i,

    // Writes to every copy
    output logic [StpBanks-1:0]                                  removed_wr_en_o,
    output logic [StpBanks-1:0][   AddrWidth-1:0]                removed_wr_addr_o,
    output logic [StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] removed_wr_data_o,

    // Staged read through the leg-3 copies, in a cycle in which leg 3 does not read
    input  logic                                                       snap_valid_i,
    input  snap_req_t                                                  snap_i,
    input  logic                                                       snap_busy_i,
    output logic                                                       snap_rd_o,
    output logic      [AddrWidth-1:0]                                  snap_rd_addr_o,
    input  logic      [ StpBanks-1:0][StpBankSlots-1:0][SlotWidth-1:0] snap_order_rd_i,
    input  logic      [ StpBanks-1:0][StpBankSlots-1:0][LiveWidth-1:0] snap_removed_rd_i,
    output logic                                                       snap_valid_o,
    output snap_rsp_t                                                  snap_o
);

  // Stages of the report, in cycles after its merge. The removals arrive in
  // R + 10 and wait for the read in R + 15, so that the write at the end of
  // R + 17 is seen from I = R + 16 as every other report effect.
  localparam int unsigned StageArrive = RptResultOffset;
  localparam int unsigned StageRead = RptVisible - 1;

  localparam int unsigned InstrBits = $bits(snap_i.instrument);
  localparam int unsigned SnapGroupBits = $bits(snap_o.slots[0].group);
  localparam int unsigned SnapPriceBits = $bits(snap_o.slots[0].price);
  localparam int unsigned SnapLiveBits = $bits(snap_o.slots[0].live);

  typedef logic [LiveWidth-1:0] count_t;
  typedef logic [StpBankSlots-1:0][LiveWidth-1:0] row_t;
  typedef logic [StpBankSlots-1:0][StpRemoveWidth-1:0] amount_t;

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  sell;
    logic [PriceWidth-1:0] price;
    count_t                added;
  } slot_t;

  // Removals delayed to their read
  logic [StpBanks-1:0] delay_valid_q[StageArrive+1:StageRead];
  logic [AddrWidth-1:0] delay_addr_q[StageArrive+1:StageRead][StpBanks];
  amount_t delay_amount_q[StageArrive+1:StageRead][StpBanks];

  // Removed rows per bank: the row being written and the row written in the cycle before
  logic [StpBanks-1:0] add_valid_q;
  logic [AddrWidth-1:0] add_addr_q[StpBanks];
  amount_t add_amount_q[StpBanks];
  logic [StpBanks-1:0] match_write_q;
  logic [StpBanks-1:0] match_written_q;
  logic [StpBanks-1:0] write_valid_q;
  logic [AddrWidth-1:0] write_addr_q[StpBanks];
  row_t write_row_q[StpBanks];
  logic [StpBanks-1:0] written_valid_q;
  logic [AddrWidth-1:0] written_addr_q[StpBanks];
  row_t written_row_q[StpBanks];
  row_t base[StpBanks];
  row_t next[StpBanks];

  // Staged read
  logic snap_pending_q;
  logic [AddrWidth-1:0] snap_addr_q;
  logic snap_outside_q;
  logic snap_data_q;
  logic snap_mask_q;
  logic snap_outside_data_q;
  logic snap_outside_mask_q;
  slot_t [StpSlots-1:0] snap_slot;
  slot_t [StpSlots-1:0] snap_slot_q;
  count_t [StpSlots-1:0] snap_live_q;

  // Delay the removals to the read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = StageArrive + 1; stage <= StageRead; stage++) begin
        delay_valid_q[stage] <= '0;
      end
    end else begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        delay_valid_q[StageArrive+1][bank] <= rel_valid_i && rel_i.banks[bank].valid;
      end
      for (int stage = StageArrive + 1; stage < StageRead; stage++) begin
        delay_valid_q[stage+1] <= delay_valid_q[stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      delay_addr_q[StageArrive+1][bank]   <= AddrWidth'(rel_i.banks[bank].instrument);
      delay_amount_q[StageArrive+1][bank] <= rel_i.banks[bank].amount;
    end
    for (int stage = StageArrive + 1; stage < StageRead; stage++) begin
      delay_addr_q[stage+1]   <= delay_addr_q[stage];
      delay_amount_q[stage+1] <= delay_amount_q[stage];
    end
  end

  // Removed rows. A read misses the writes of the two reports before on its
  // row, which are taken from the write registers instead, matched one cycle
  // early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= '0;
      match_write_q <= '0;
      match_written_q <= '0;
      write_valid_q <= '0;
      written_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < StpBanks; bank++) begin
        match_write_q[bank] <= delay_valid_q[StageRead][bank] && add_valid_q[bank] &&
            add_addr_q[bank] == delay_addr_q[StageRead][bank];
        match_written_q[bank] <= delay_valid_q[StageRead][bank] && write_valid_q[bank] &&
            write_addr_q[bank] == delay_addr_q[StageRead][bank];
      end
      add_valid_q <= delay_valid_q[StageRead];
      write_valid_q <= add_valid_q;
      written_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      add_addr_q[bank] <= delay_addr_q[StageRead][bank];
      add_amount_q[bank] <= delay_amount_q[StageRead][bank];
      write_addr_q[bank] <= add_addr_q[bank];
      write_row_q[bank] <= next[bank];
      written_addr_q[bank] <= write_addr_q[bank];
      written_row_q[bank] <= write_row_q[bank];
    end
  end

  // Add the removals to the youngest row
  always_comb begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      if (match_write_q[bank]) begin
        base[bank] = write_row_q[bank];
      end else if (match_written_q[bank]) begin
        base[bank] = written_row_q[bank];
      end else begin
        base[bank] = removed_rd_i[bank];
      end
      for (int slot = 0; slot < StpBankSlots; slot++) begin
        next[bank][slot] = base[bank][slot] + count_t'(add_amount_q[bank][slot]);
      end
    end
  end

  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_removed
    assign removed_rd_en_o[bank]   = delay_valid_q[StageRead][bank];
    assign removed_rd_addr_o[bank] = delay_addr_q[StageRead][bank];
    assign removed_wr_en_o[bank]   = write_valid_q[bank];
    assign removed_wr_addr_o[bank] = write_addr_q[bank];
    assign removed_wr_data_o[bank] = write_row_q[bank];
  end

  // Staged read: take the request in T + 1 and read the leg-3 copies in the
  // first cycle X from T + 2 on in which no leg 3 reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pending_q <= 1'b0;
      snap_data_q <= 1'b0;
      snap_mask_q <= 1'b0;
      snap_valid_o <= 1'b0;
    end else begin
      if (snap_valid_i) begin
        snap_pending_q <= 1'b1;
      end else if (snap_rd_o) begin
        snap_pending_q <= 1'b0;
      end
      snap_data_q  <= snap_rd_o;
      snap_mask_q  <= snap_data_q;
      snap_valid_o <= snap_mask_q;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_valid_i) begin
      snap_addr_q <= AddrWidth'(snap_i.instrument);
      snap_outside_q <= 32'(snap_i.instrument) >= CFG.instruments;
    end
  end

  assign snap_rd_o = snap_pending_q && !snap_busy_i;
  assign snap_rd_addr_o = snap_addr_q;

  // Live counts in X + 1, free slots and instruments outside the table
  // cleared in X + 2, and the response from registers in X + 3
  for (genvar slot = 0; slot < StpSlots; slot++) begin : g_snap_slot
    assign snap_slot[slot] = slot_t'(snap_order_rd_i[slot/StpBankSlots][slot%StpBankSlots]);
  end

  always_ff @(posedge clk) begin
    snap_outside_data_q <= snap_outside_q;
    snap_outside_mask_q <= snap_outside_data_q;
    for (int slot = 0; slot < StpSlots; slot++) begin
      snap_slot_q[slot] <= snap_slot[slot];
      snap_live_q[slot] <= snap_slot[slot].added -
          snap_removed_rd_i[slot/StpBankSlots][slot%StpBankSlots];
    end
    for (int slot = 0; slot < StpSlots; slot++) begin
      if (snap_outside_mask_q || snap_live_q[slot] == '0) begin
        snap_o.slots[slot] <= '0;
      end else begin
        snap_o.slots[slot].group <= SnapGroupBits'(snap_slot_q[slot].group);
        snap_o.slots[slot].sell  <= snap_slot_q[slot].sell;
        snap_o.slots[slot].price <= SnapPriceBits'(snap_slot_q[slot].price);
        snap_o.slots[slot].live  <= SnapLiveBits'(snap_live_q[slot]);
      end
    end
  end

  if (InstrBits < AddrWidth) begin : g_width_check
    $error("mrg_stp_rpt: instrument field narrower than the table address");
  end

`ifndef SYNTHESIS
  localparam int unsigned SnapWaitMax = SnapBound - SnapReadToRsp - 2;

  row_t shadow_q[StpBanks][CFG.instruments];
  logic [SnapReadToRsp:1] snap_rd_q;
  int unsigned snap_wait_q;

  // Track the latest removed row of every instrument
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < StpBanks; bank++) begin
      if (init_valid_i) begin
        shadow_q[bank][init_addr_i] <= '0;
      end else if (add_valid_q[bank]) begin
        shadow_q[bank][add_addr_q[bank]] <= next[bank];
      end
    end
  end

  // Forwarding picks the youngest write of the row, and a report removes
  // at most two references from a slot
  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_removed_check
    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[bank] && match_write_q[bank] |->
        write_valid_q[bank] && write_addr_q[bank] == add_addr_q[bank])
    else $error("mrg_stp_rpt: removal forwarded from the wrong report");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[bank] && !match_write_q[bank] |->
        !(write_valid_q[bank] && write_addr_q[bank] == add_addr_q[bank]))
    else $error("mrg_stp_rpt: removal missed a forward from the report before");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[bank] && !match_write_q[bank] && !match_written_q[bank] |->
        !(written_valid_q[bank] && written_addr_q[bank] == add_addr_q[bank]))
    else $error("mrg_stp_rpt: removal missed a forward from the older report");

    assert property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[bank] |-> base[bank] == shadow_q[bank][add_addr_q[bank]])
    else $error("mrg_stp_rpt: removed row is not the youngest of its instrument");

    assert property (@(posedge clk) disable iff (!rst_n)
        rel_valid_i && rel_i.banks[bank].valid |-> rel_i.banks[bank].amount != '0 &&
        rel_i.banks[bank].amount[0] <= StpRemoveWidth'(2) &&
        rel_i.banks[bank].amount[1] <= StpRemoveWidth'(2))
    else $error("mrg_stp_rpt: removal of bank %0d outside 1 to 2 per slot", bank);
  end

  // No report or staged read during the table clear
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_i |-> !rel_valid_i && add_valid_q == '0 && removed_wr_en_o == '0 &&
      !snap_valid_i && !snap_pending_q)
  else $error("mrg_stp_rpt: report or staged read during table clear");

  // One staged read at a time, read within the bound and answered exactly
  // SnapReadToRsp cycles after its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_rd_q   <= '0;
      snap_wait_q <= 0;
    end else begin
      snap_rd_q   <= {snap_rd_q[SnapReadToRsp-1:1], snap_rd_o};
      snap_wait_q <= (snap_pending_q && !snap_rd_o) ? snap_wait_q + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_valid_i |-> !snap_pending_q && snap_rd_q == '0)
  else $error("mrg_stp_rpt: staged read requested while one is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) snap_wait_q <= SnapWaitMax)
  else $error("mrg_stp_rpt: staged read waited past its bound");

  assert property (@(posedge clk) disable iff (!rst_n) snap_valid_o == snap_rd_q[SnapReadToRsp])
  else
    $error("mrg_stp_rpt: staged read answered other than %0d cycles after its read", SnapReadToRsp);

  // Removals of back-to-back reports on one row, and a staged read that waited
  for (genvar bank = 0; bank < StpBanks; bank++) begin : g_removed_cover
    cp_stp_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n) add_valid_q[bank] && match_write_q[bank]);

    cp_stp_remove_two :
    cover property (@(posedge clk) disable iff (!rst_n)
        add_valid_q[bank] && (add_amount_q[bank][0] == 2'd2 || add_amount_q[bank][1] == 2'd2));
  end

  cp_stp_snap_waits :
  cover property (@(posedge clk) disable iff (!rst_n) snap_pending_q && snap_busy_i);
`endif

endmodule
