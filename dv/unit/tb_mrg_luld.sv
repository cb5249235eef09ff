// Plan entry unit testbench

`timescale 1ns / 1ps

module tb_mrg_luld;
  import mrg_pkg::*;
  import tb_mrg_rng_pkg::*;

`ifdef MRG_TB_LARGE
  localparam mrg_cfg_t CFG = CFG_LARGE;
`else
  localparam mrg_cfg_t CFG = CFG_SMALL;
`endif
  localparam int unsigned Depth = CFG.instruments;
  localparam int unsigned Classes = CFG.classes;
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned ResetEvery = 15000;
  localparam int unsigned WatchdogCycles = 8 * Depth + 2 * RandomCycles + 20000;
  localparam longint unsigned PriceMax = 64'hFFFF_FFFF;
  localparam longint unsigned FractionMax = 64'hFFFF;

  tb_mrg_rng rng = new(0);

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // DUT ports
  logic       init_done;
  logic       op_valid;
  luld_op_t   op;
  class_rec_t class_in;
  logic       plan_wr_valid;
  plan_wr_t   plan_wr;

  mrg_luld #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done),
      .op_valid_i     (op_valid),
      .op_i           (op),
      .class_i        (class_in),
      .plan_wr_valid_o(plan_wr_valid),
      .plan_wr_o      (plan_wr)
  );

  // Last well-formed status of each instrument, UNKNOWN when absent
  typedef struct {
    plan_state_e     state;
    longint unsigned price;
    longint unsigned extension;
  } status_m_t;

  status_m_t   status_m  [int unsigned];
  class_rec_t  class_m   [int unsigned];
  int unsigned class_of_m[int unsigned];

  // Operation of the cycle before, whose class is presented in this one
  typedef struct {
    bit              valid;
    bit              writes;
    int unsigned     instrument;
    status_m_t       status;
    longint unsigned low;
    longint unsigned high;
  } previous_t;

  previous_t   previous;
  plan_wr_t    expected  [int unsigned];

  int unsigned errors;
  int unsigned cycle;
  int unsigned counts    [string];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  function automatic status_m_t status_at(input int unsigned instrument);
    status_m_t unknown;
    unknown.state = PLAN_UNKNOWN;
    unknown.price = 0;
    unknown.extension = 0;
    if (status_m.exists(instrument)) return status_m[instrument];
    return unknown;
  endfunction

  function automatic int unsigned class_index(input int unsigned instrument);
    if (class_of_m.exists(instrument)) return class_of_m[instrument];
    return instrument % Classes;
  endfunction

  function automatic class_rec_t class_at(input int unsigned instrument);
    int unsigned index = class_index(instrument);
    if (class_m.exists(index)) return class_m[index];
    return '0;
  endfunction

  // Collar from the specification, in 64-bit arithmetic
  function automatic plan_rec_t collar(input longint unsigned price,
                                       input longint unsigned extension,
                                       input class_rec_t params);
    longint unsigned fraction;
    longint unsigned rounded;
    longint unsigned width;
    plan_rec_t       plan;

    fraction = longint'(params.auc_fraction) + extension * longint'(params.auc_step);
    if (fraction > FractionMax) fraction = FractionMax;
    rounded = (price * fraction + 64'h8000) >> 16;
    width = rounded > longint'(params.auc_min) ? rounded : longint'(params.auc_min);

    plan.state = PLAN_AUCTION;
    plan.low = width > price ? '0 : PriceWidth'(price - width);
    plan.high = price + width > PriceMax ? '1 : PriceWidth'(price + width);
    return plan;
  endfunction

  // Tally the corner that an expected entry exercises
  task automatic tally(input plan_rec_t plan, input longint unsigned price,
                       input longint unsigned extension, input class_rec_t params);
    longint unsigned fraction;
    longint unsigned product;
    fraction = longint'(params.auc_fraction) + extension * longint'(params.auc_step);
    counts[$sformatf("write_%s", plan.state.name())]++;
    if (plan.state != PLAN_AUCTION) return;
    if (fraction > FractionMax) counts["fraction_saturated"]++;
    if (fraction > FractionMax) fraction = FractionMax;
    product = price * fraction;
    if (product[15:0] == 16'h8000) counts["round_half"]++;
    if (product[15:0] == 16'h7FFF) counts["round_below_half"]++;
    if ((product + 64'h8000) >> 16 < longint'(params.auc_min)) counts["minimum_wins"]++;
    if (plan.low == '0) counts["low_saturated"]++;
    if (plan.high == '1) counts["high_saturated"]++;
  endtask

  // Expected entry of the operation of the cycle before
  task automatic expect_previous(input int unsigned write_cycle);
    plan_wr_t entry;
    if (!previous.valid || !previous.writes) return;
    entry.instrument = InstrWidth'(previous.instrument);
    entry.plan.state = previous.status.state;
    entry.plan.low = '0;
    entry.plan.high = '0;
    case (previous.status.state)
      PLAN_CONTINUOUS: begin
        entry.plan.low  = PriceWidth'(previous.low);
        entry.plan.high = PriceWidth'(previous.high);
      end
      PLAN_AUCTION: begin
        entry.plan = collar(previous.status.price, previous.status.extension, class_in);
      end
      default: ;
    endcase
    tally(entry.plan, previous.status.price, previous.status.extension, class_in);
    expected[write_cycle] = entry;
  endtask

  task automatic check_cycle();
    if (!init_done && plan_wr_valid !== 1'b0) fail("plan write during initialization");
    if (plan_wr_valid === 1'b1) begin
      if (!expected.exists(cycle)) begin
        fail($sformatf("unexpected plan write %p", plan_wr));
      end else if (plan_wr !== expected[cycle]) begin
        fail($sformatf("plan write %p, expected %p", plan_wr, expected[cycle]));
      end else begin
        counts["writes_checked"]++;
      end
    end else if (plan_wr_valid !== 1'b0) begin
      fail("unknown plan write valid");
    end else if (expected.exists(cycle)) begin
      fail($sformatf("missing plan write %p", expected[cycle]));
    end
    expected.delete(cycle);
  endtask

  // Random fill for fields that the unit must ignore
  function automatic luld_op_t junk_op();
    luld_op_t junk;
    junk.status = rng.range(1);
    junk.reband = rng.range(1);
    junk.instrument = InstrWidth'(rng.next32());
    junk.fields.state = plan_state_e'(rng.range(7));
    junk.fields.extension = ExtWidth'(rng.next32());
    junk.fields.auction_price = rng.next32();
    junk.fields.low = rng.next32();
    junk.fields.high = rng.next32();
    return junk;
  endfunction

  function automatic class_rec_t junk_class();
    class_rec_t junk;
    junk = {rng.next64(), rng.next64()};
    return junk;
  endfunction

  // One cycle: the class of the last operation, this cycle's operation, then the check
  task automatic step(input bit valid, input luld_op_t op_now);
    @(negedge clk);
    cycle++;

    class_in = previous.valid ? class_at(previous.instrument) : junk_class();
    expect_previous(cycle - 1 + MdVisible);

    op_valid = valid;
    op = valid ? op_now : junk_op();
    previous.valid = valid && (op_now.status || op_now.reband);
    previous.writes = 0;
    if (previous.valid) begin
      previous.instrument = 32'(op_now.instrument);
      if (op_now.status) begin
        previous.status.state = op_now.fields.state;
        previous.status.price = longint'(op_now.fields.auction_price);
        previous.status.extension = longint'(op_now.fields.extension);
        previous.low = longint'(op_now.fields.low);
        previous.high = longint'(op_now.fields.high);
        previous.writes = 1;
        status_m[previous.instrument] = previous.status;
        counts["status_ops"]++;
      end else begin
        previous.status = status_at(previous.instrument);
        previous.writes = previous.status.state == PLAN_AUCTION;
        counts[previous.writes ? "reband_writes" : "reband_silent"]++;
      end
    end else if (valid) begin
      counts["trade_quote_ops"]++;
    end

    #0.5;
    check_cycle();
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step(0, '0);
  endtask

  // Let every expected write come out
  task automatic drain();
    idle(MdVisible + 2);
    if (expected.size() != 0) fail($sformatf("%0d plan writes never came", expected.size()));
  endtask

  function automatic luld_op_t status_op(input int unsigned instrument, input plan_state_e state,
                                         input longint unsigned price,
                                         input longint unsigned extension,
                                         input longint unsigned low = 0,
                                         input longint unsigned high = 0);
    luld_op_t made;
    made = junk_op();
    made.status = 1;
    made.reband = 0;
    made.instrument = InstrWidth'(instrument);
    made.fields.state = state;
    if (state == PLAN_AUCTION || rng.range(1) == 0) begin
      made.fields.auction_price = PriceWidth'(price);
      made.fields.extension = ExtWidth'(extension);
    end
    if (state == PLAN_CONTINUOUS || rng.range(1) == 0) begin
      made.fields.low  = PriceWidth'(low);
      made.fields.high = PriceWidth'(high);
    end
    return made;
  endfunction

  function automatic luld_op_t reband_op(input int unsigned instrument);
    luld_op_t made;
    made = junk_op();
    made.status = 0;
    made.reband = 1;
    made.instrument = InstrWidth'(instrument);
    return made;
  endfunction

  function automatic luld_op_t trade_op(input int unsigned instrument);
    luld_op_t made;
    made = junk_op();
    made.status = 0;
    made.reband = 0;
    made.instrument = InstrWidth'(instrument);
    return made;
  endfunction

  function automatic class_rec_t auction_class(input longint unsigned fraction,
                                               input longint unsigned step_size,
                                               input longint unsigned minimum);
    class_rec_t made;
    made = junk_class();
    made.auc_fraction = FractionWidth'(fraction);
    made.auc_step = FractionWidth'(step_size);
    made.auc_min = PriceWidth'(minimum);
    return made;
  endfunction

  // Reset, then wait out the initialization and check its length
  task automatic reset_unit(input int unsigned hold);
    int unsigned sweep;
    if ($time == 0) #0.5;
    else @(negedge clk);
    rst_n = 0;
    op_valid = 0;
    repeat (hold) @(negedge clk);
    #0.5;
    if (plan_wr_valid !== 1'b0 || init_done !== 1'b0) fail("outputs not cleared in reset");
    rst_n = 1;

    status_m.delete();
    expected.delete();
    previous.valid = 0;
    previous.writes = 0;

    sweep = 0;
    while (init_done !== 1'b1 && sweep <= 2 * Depth) begin
      @(negedge clk);
      sweep++;
      #0.5;
      if (plan_wr_valid !== 1'b0) fail("plan write during initialization");
    end
    $display("initialization took %0d cycles", sweep);
    if (sweep != Depth) fail($sformatf("initialization took %0d cycles, not %0d", sweep, Depth));
    counts["resets"]++;
  endtask

  // Change a class once the operation before has taken its class in U + 1
  task automatic set_class(input int unsigned index, input class_rec_t params);
    idle(1);
    class_m[index] = params;
  endtask

  // Solve P * f = target modulo 2^16 for odd f
  function automatic longint unsigned price_for_low_bits(input longint unsigned fraction,
                                                         input longint unsigned target,
                                                         input longint unsigned high_part);
    longint unsigned inverse;
    inverse = fraction;
    repeat (5) inverse = (inverse * (2 - fraction * inverse)) & 64'hFFFF;
    return (high_part << 16) | ((target * inverse) & 64'hFFFF);
  endfunction

  task automatic directed_after_init();
    $display("directed: operations right after the initialization");
    class_m[0] = auction_class(16'h0CCD, 16'h0290, 0);
    class_of_m[0] = 0;
    class_of_m[1] = 0;
    step(1, reband_op(0));
    step(1, status_op(1, PLAN_AUCTION, 1000, 2));
    step(1, reband_op(1));
    step(1, reband_op(Depth - 1));
    drain();
  endtask

  task automatic directed_spec_example();
    $display("directed: example of the specification and every extension count");
    class_m[1] = auction_class(16'h0CCD, 16'h0290, 0);
    class_of_m[5] = 1;
    if (collar(1000, 2, class_m[1]) != plan_rec_t'{PLAN_AUCTION, 930, 1070})
      fail("reference model misses the example of the specification");
    for (int unsigned extension = 0; extension <= ExtMax; extension++) begin
      step(1, status_op(5, PLAN_AUCTION, 1000, extension));
      step(1, reband_op(5));
    end
    drain();
  endtask

  task automatic directed_rounding();
    longint unsigned fraction;
    longint unsigned price;
    $display("directed: rounding at one half and one below");
    class_of_m[6] = 2;
    set_class(2, auction_class(1, 0, 0));
    step(1, status_op(6, PLAN_AUCTION, 32768, 0));
    step(1, status_op(6, PLAN_AUCTION, 32767, 0));
    step(1, status_op(6, PLAN_AUCTION, 98304, 0));
    step(1, status_op(6, PLAN_AUCTION, 98303, 0));
    for (int unsigned trial = 0; trial < 64; trial++) begin
      fraction = longint'(rng.next32() | 1) & 64'hFFFF;
      set_class(2, auction_class(fraction, 0, 0));
      price = price_for_low_bits(fraction, 64'h8000, longint'(rng.range(16'hFFFF)));
      if (price == 0) price = 64'h1_0000;
      step(1, status_op(6, PLAN_AUCTION, price, 0));
      price = price_for_low_bits(fraction, 64'h7FFF, longint'(rng.range(16'hFFFF)));
      if (price == 0) price = 64'h1_0000;
      step(1, status_op(6, PLAN_AUCTION, price, 0));
    end
    drain();
  endtask

  task automatic directed_saturation();
    $display("directed: fraction, low edge and high edge saturation, minimum width");
    class_of_m[7] = 3;

    // a + e * s at and above 2^16 - 1
    set_class(3, auction_class(16'hFFF0, 16'h000F, 0));
    step(1, status_op(7, PLAN_AUCTION, 1000, 1));
    set_class(3, auction_class(16'hFFF0, 16'h0010, 0));
    step(1, status_op(7, PLAN_AUCTION, 1000, 1));
    set_class(3, auction_class(16'hFFFF, 16'hFFFF, 0));
    step(1, status_op(7, PLAN_AUCTION, 123456789, 7));

    // r below m
    set_class(3, auction_class(16'h0100, 0, 50));
    step(1, status_op(7, PLAN_AUCTION, 100, 0));
    set_class(3, auction_class(16'h0100, 16'h0100, 64'hFFFF_FFFF));
    step(1, status_op(7, PLAN_AUCTION, 100, 3));

    // P near the top, high edge saturates
    set_class(3, auction_class(16'h1000, 0, 0));
    step(1, status_op(7, PLAN_AUCTION, 64'hFFFF_FF00, 0));
    step(1, status_op(7, PLAN_AUCTION, 64'hFFFF_FFFF, 0));
    set_class(3, auction_class(0, 0, 1));
    step(1, status_op(7, PLAN_AUCTION, 64'hFFFF_FFFE, 0));
    step(1, status_op(7, PLAN_AUCTION, 64'hFFFF_FFFF, 0));

    // P below w, low edge saturates, and w equal to P
    set_class(3, auction_class(16'h0100, 0, 100));
    step(1, status_op(7, PLAN_AUCTION, 10, 0));
    step(1, status_op(7, PLAN_AUCTION, 100, 0));
    step(1, status_op(7, PLAN_AUCTION, 101, 0));
    set_class(3, auction_class(16'hFFFF, 0, 0));
    step(1, status_op(7, PLAN_AUCTION, 1, 0));
    step(1, status_op(7, PLAN_AUCTION, 3, 0));
    drain();
  endtask

  task automatic directed_other_states();
    $display("directed: CONTINUOUS edges, NONE and HALTED");
    step(1, status_op(8, PLAN_CONTINUOUS, 0, 0, 968, 1070));
    step(1, status_op(8, PLAN_CONTINUOUS, 0, 0, 0, 1));
    step(1, status_op(8, PLAN_CONTINUOUS, 0, 0, 500, 500));
    step(1, status_op(8, PLAN_CONTINUOUS, 0, 0, 64'hFFFF_FFFF, 64'hFFFF_FFFF));
    for (int unsigned trial = 0; trial < 16; trial++) begin
      step(1, status_op(8, PLAN_NONE, rng.next32(), rng.range(7), rng.next32(), rng.next32()));
      step(1, status_op(8, PLAN_HALTED, rng.next32(), rng.range(7), rng.next32(), rng.next32()));
    end
    step(1, trade_op(8));
    step(1, trade_op(9));
    drain();
  endtask

  task automatic directed_same_instrument();
    $display("directed: status and re-band of one instrument back to back");
    class_of_m[10] = 4;
    class_m[4] = auction_class(16'h0800, 16'h0400, 5);

    // Status first, then re-band, in each state
    step(1, status_op(10, PLAN_AUCTION, 5000, 1));
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_CONTINUOUS, 0, 0, 4900, 5100));
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_HALTED, 0, 0));
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_NONE, 0, 0));
    step(1, reband_op(10));

    // Re-band first, then status
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_AUCTION, 7000, 4));
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_AUCTION, 7100, 5));
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_HALTED, 0, 0));
    step(1, reband_op(10));

    // A re-band on every cycle with the status in between
    step(1, status_op(10, PLAN_AUCTION, 1234, 0));
    step(1, reband_op(10));
    step(1, reband_op(10));
    step(1, status_op(10, PLAN_AUCTION, 4321, 7));
    step(1, reband_op(10));
    drain();
  endtask

  task automatic directed_reband_states();
    $display("directed: re-band of an instrument in each state");
    class_of_m[11] = 5;
    class_m[5] = auction_class(16'h2000, 16'h0100, 3);
    step(1, reband_op(11));
    step(1, status_op(12, PLAN_NONE, 0, 0));
    step(1, status_op(13, PLAN_CONTINUOUS, 0, 0, 10, 20));
    step(1, status_op(14, PLAN_AUCTION, 77777, 6));
    step(1, status_op(15, PLAN_HALTED, 0, 0));
    for (int unsigned instrument = 11; instrument <= 15; instrument++) begin
      step(1, reband_op(instrument));
    end
    idle(3);
    for (int unsigned instrument = 15; instrument >= 11; instrument--) begin
      step(1, reband_op(instrument));
    end
    drain();
  endtask

  task automatic directed_class_change();
    $display("directed: class change between a status and a re-band");
    class_of_m[16] = 6;
    class_m[6] = auction_class(16'h1000, 16'h0800, 0);
    step(1, status_op(16, PLAN_AUCTION, 20000, 2));
    idle(2);
    class_m[6] = auction_class(16'h0400, 16'h0100, 0);
    step(1, reband_op(16));
    class_m[6] = auction_class(16'h0400, 16'h0100, 5000);
    step(1, reband_op(16));
    class_of_m[16] = 7;
    class_m[7] = auction_class(16'hF000, 16'h1000, 0);
    step(1, reband_op(16));

    // The class changes in U + 1 of the status itself
    step(1, status_op(16, PLAN_AUCTION, 30000, 1));
    class_m[7] = auction_class(16'h0010, 0, 0);
    step(1, reband_op(16));
    drain();
  endtask

  task automatic directed_reset();
    $display("directed: reset in mid-traffic");
    class_of_m[17] = 8;
    class_m[8] = auction_class(16'h1000, 0, 0);
    step(1, status_op(17, PLAN_AUCTION, 1000, 0));
    step(1, status_op(18, PLAN_HALTED, 0, 0));
    for (int unsigned index = 0; index < 10; index++) step(1, reband_op(17));
    reset_unit(3);
    step(1, reband_op(17));
    step(1, reband_op(18));
    step(1, status_op(17, PLAN_AUCTION, 2000, 1));
    step(1, reband_op(17));
    drain();
  endtask

  // Random traffic, back to back, on few instruments
  function automatic int unsigned pick_instrument();
    if (rng.range(7) != 0) return rng.range(5);
    return rng.range(Depth - 1);
  endfunction

  function automatic longint unsigned pick_price();
    case (rng.range(5))
      0: return longint'(rng.range(200) + 1);
      1: return 64'hFFFF_FFFF - longint'(rng.range(1000000));
      2: return longint'(rng.range(100000) + 1);
      default: return longint'(rng.next32() | 1);
    endcase
  endfunction

  function automatic longint unsigned pick_fraction();
    case (rng.range(3))
      0: return longint'(rng.range(16'h0400));
      1: return 64'hFFFF - longint'(rng.range(16'h0400));
      default: return longint'(rng.range(16'hFFFF));
    endcase
  endfunction

  function automatic class_rec_t random_class();
    longint unsigned minimum;
    case (rng.range(3))
      0: minimum = 0;
      1: minimum = longint'(rng.range(1000));
      2: minimum = longint'(rng.next32());
      default: minimum = longint'(rng.range(100000));
    endcase
    return auction_class(pick_fraction(), pick_fraction() >> rng.range(16), minimum);
  endfunction

  function automatic luld_op_t random_status(input int unsigned instrument);
    longint unsigned low;
    longint unsigned high;
    case (rng.range(5))
      0: return status_op(instrument, PLAN_NONE, rng.next32(), rng.range(7));
      1: return status_op(instrument, PLAN_HALTED, rng.next32(), rng.range(7));
      2: begin
        high = longint'(rng.range(32'hFFFF_FFFF, 1));
        low = longint'(rng.range(32'(high)));
        return status_op(instrument, PLAN_CONTINUOUS, rng.next32(), rng.range(7), low, high);
      end
      default: return status_op(instrument, PLAN_AUCTION, pick_price(), rng.range(7));
    endcase
  endfunction

  task automatic random_run(input int unsigned cycles);
    $display("random: %0d cycles", cycles);
    for (int unsigned index = 0; index < Classes; index++) class_m[index] = random_class();
    for (int unsigned index = 1; index <= cycles; index++) begin
      int unsigned pick;
      int unsigned instrument;

      if (rng.range(15) == 0) class_m[rng.range(Classes - 1)] = random_class();
      if (rng.range(63) == 0) class_of_m[rng.range(5)] = rng.range(Classes - 1);

      pick = rng.range(19);
      instrument = pick_instrument();
      if (pick < 2) step(0, '0);
      else if (pick < 8) step(1, random_status(instrument));
      else if (pick < 16) step(1, reband_op(instrument));
      else step(1, trade_op(instrument));

      if (index % ResetEvery == 0 && index != cycles) reset_unit(1 + rng.range(3));
      if (index % 10000 == 0) $display("random: %0d cycles, %0d writes checked", index,
                                       counts["writes_checked"]);
    end
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    previous.valid = 0;
    previous.writes = 0;
    op_valid = 0;
    op = '0;
    class_in = '0;

    $display("seed %0d, %0d instruments", plusarg_seed(), Depth);
    reset_unit(3);

    directed_after_init();
    directed_spec_example();
    directed_rounding();
    directed_saturation();
    directed_other_states();
    directed_same_instrument();
    directed_reband_states();
    directed_class_change();
    directed_reset();
    random_run(RandomCycles);

    foreach (counts[name]) $display("count %s: %0d", name, counts[name]);
    if (counts["round_half"] < 10 || counts["round_below_half"] < 10 ||
        counts["fraction_saturated"] < 10 || counts["minimum_wins"] < 10 ||
        counts["low_saturated"] < 10 || counts["high_saturated"] < 10 ||
        counts["reband_writes"] < 1000 || counts["reband_silent"] < 1000 ||
        counts["write_PLAN_CONTINUOUS"] < 1000 || counts["resets"] < 3)
      fail("a corner was reached too rarely");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
