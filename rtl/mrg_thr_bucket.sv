// Token bucket commit pipeline

module mrg_thr_bucket
  import mrg_pkg::*;
#(
    parameter int unsigned INDEX_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                     valid_i,
    input logic [  INDEX_WIDTH-1:0] index_i,
    input logic [    TimeWidth-1:0] time_i,
    input logic [IntervalWidth-1:0] interval_i,
    input logic [IntervalWidth-1:0] burst_i,
    input logic [LegCountWidth-1:0] tokens_i,
    input logic [    TimeWidth-1:0] tat_i,

    input logic accept_i,

    output logic conform_o,

    output logic                   wr_valid_o,
    output logic [INDEX_WIDTH-1:0] wr_index_o,
    output logic [  TimeWidth-1:0] wr_tat_o
);

  // The limit t + B - (m - 1) * T can be negative, so it is kept signed with room for
  // the carry of t + B
  localparam int unsigned LimitWidth = TimeWidth + 2;
  localparam int unsigned ScaledWidth = IntervalWidth + LegCountWidth;

  typedef logic signed [LimitWidth-1:0] limit_t;
  typedef logic [ScaledWidth-1:0] scaled_t;

  // Read stage, settle stage, both-outcome stage and commit stage
  logic                        valid7_q;
  logic                        valid8_q;
  logic                        valid9_q;
  logic    [  INDEX_WIDTH-1:0] index7_q;
  logic    [  INDEX_WIDTH-1:0] index8_q;
  logic    [  INDEX_WIDTH-1:0] index9_q;
  logic                        match79_q;
  logic                        match89_q;
  logic    [    TimeWidth-1:0] time7_q;
  logic    [    TimeWidth-1:0] time8_q;
  logic    [IntervalWidth-1:0] interval7_q;
  scaled_t                     spacing7_q;
  scaled_t                     ahead7_q;
  scaled_t                     spacing8_q;
  logic    [IntervalWidth-1:0] burst7_q;
  logic                        active8_q;
  logic                        active9_q;
  limit_t                      limit8_q;
  logic    [    TimeWidth-1:0] restart8_q;
  logic    [    TimeWidth-1:0] tat7_q;
  logic    [    TimeWidth-1:0] tat8_q;
  logic    [    TimeWidth-1:0] next9_q;
  logic                        conform9_q;

  // Committed updates still on their way to the table
  logic                        wr_valid2_q;
  logic    [  INDEX_WIDTH-1:0] wr_index2_q;
  logic    [    TimeWidth-1:0] wr_tat2_q;

  logic                        commit_update;
  logic    [    TimeWidth-1:0] tat_read;
  logic                        hit8;
  logic    [    TimeWidth-1:0] tat_if_accept;
  logic                        conform_if_accept;
  logic                        conform_if_reject;
  logic    [    TimeWidth-1:0] next_if_accept;
  logic    [    TimeWidth-1:0] next_if_reject;

  // Take the time or the bucket's own arrival time, whichever is later
  function automatic logic [TimeWidth-1:0] next_tat(
      input logic [TimeWidth-1:0] tat, input logic [TimeWidth-1:0] now, input scaled_t spacing,
      input logic [TimeWidth-1:0] restart);
    return (tat >= now) ? tat + TimeWidth'(spacing) : restart;
  endfunction

  // Multiply the interval by a token count of up to four, with one shift and one add
  function automatic scaled_t scale(input logic [IntervalWidth-1:0] interval,
                                    input logic [LegCountWidth-1:0] count);
    scaled_t times_one;
    scaled_t times_two;
    scaled_t times_three;
    times_one   = scaled_t'(interval);
    times_two   = times_one << 1;
    times_three = times_one + times_two;
    case (count)
      LegCountWidth'(1): return times_one;
      LegCountWidth'(2): return times_two;
      LegCountWidth'(3): return times_three;
      LegCountWidth'(4): return times_one << 2;
      default: return '0;
    endcase
  endfunction

  // The arrival time is within the limit
  function automatic logic in_limit(input limit_t limit, input logic [TimeWidth-1:0] tat);
    return limit >= limit_t'({2'b00, tat});
  endfunction

  // Flag a commit that updates this bucket
  assign commit_update = accept_i && valid9_q && active9_q;

  // Forward commits that the table read missed, latest first
  always_comb begin
    tat_read = tat_i;
    if (wr_valid2_q && (wr_index2_q == index_i)) tat_read = wr_tat2_q;
    if (wr_valid_o && (wr_index_o == index_i)) tat_read = wr_tat_o;
    if (commit_update && (index9_q == index_i)) tat_read = next9_q;
  end

  // Evaluate both outcomes of the commit in progress. Its accept arrives late in the cycle,
  // so it only selects between the two results at the register inputs.
  assign hit8 = valid9_q && active9_q && match89_q;
  assign tat_if_accept = hit8 ? next9_q : tat8_q;
  assign conform_if_accept = !active8_q || in_limit(limit8_q, tat_if_accept);
  assign conform_if_reject = !active8_q || in_limit(limit8_q, tat8_q);
  assign next_if_accept = next_tat(tat_if_accept, time8_q, spacing8_q, restart8_q);
  assign next_if_reject = next_tat(tat8_q, time8_q, spacing8_q, restart8_q);

  // Advance valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid7_q    <= 1'b0;
      valid8_q    <= 1'b0;
      valid9_q    <= 1'b0;
      wr_valid_o  <= 1'b0;
      wr_valid2_q <= 1'b0;
    end else begin
      valid7_q    <= valid_i;
      valid8_q    <= valid7_q;
      valid9_q    <= valid8_q;
      wr_valid_o  <= commit_update;
      wr_valid2_q <= wr_valid_o;
    end
  end

  // Advance stage data
  always_ff @(posedge clk) begin
    index7_q    <= index_i;
    time7_q     <= time_i;
    interval7_q <= interval_i;
    spacing7_q  <= scale(interval_i, tokens_i);
    ahead7_q    <= scale(interval_i, tokens_i - LegCountWidth'(1));
    burst7_q    <= burst_i;
    tat7_q      <= tat_read;
    match79_q   <= index_i == index8_q;

    index8_q    <= index7_q;
    time8_q     <= time7_q;
    spacing8_q  <= spacing7_q;
    active8_q   <= interval7_q != '0;
    limit8_q    <= limit_t'(time7_q) + limit_t'(burst7_q) - limit_t'(ahead7_q);
    restart8_q  <= time7_q + TimeWidth'(spacing7_q);
    tat8_q      <= (commit_update && match79_q) ? next9_q : tat7_q;
    match89_q   <= index7_q == index8_q;

    index9_q    <= index8_q;
    active9_q   <= active8_q;
    conform9_q  <= accept_i ? conform_if_accept : conform_if_reject;
    next9_q     <= accept_i ? next_if_accept : next_if_reject;

    wr_index_o  <= index9_q;
    wr_tat_o    <= next9_q;
    wr_index2_q <= wr_index_o;
    wr_tat2_q   <= wr_tat_o;
  end

  assign conform_o = conform9_q;

`ifndef SYNTHESIS
  logic no_wrap_accept;
  logic no_wrap_reject;

  // Find updates that stay below 2^64
  function automatic logic no_carry(input logic [TimeWidth-1:0] base, input scaled_t spacing);
    logic [TimeWidth:0] sum;
    sum = (TimeWidth + 1)'(base) + (TimeWidth + 1)'(spacing);
    return !sum[TimeWidth];
  endfunction

  assign no_wrap_accept = no_carry(tat_if_accept, spacing8_q) && no_carry(time8_q, spacing8_q);
  assign no_wrap_reject = no_carry(tat8_q, spacing8_q) && no_carry(time8_q, spacing8_q);

  // Token counts of one to four
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i |-> tokens_i >= LegCountWidth'(1) && tokens_i <= LegCountWidth'(LegMax))
  else $error("bucket token count out of range");

  // Check that arrival times never move back
  assert property (@(posedge clk) disable iff (!rst_n)
      valid8_q && active8_q && no_wrap_accept |-> next_if_accept >= tat_if_accept)
  else $error("bucket arrival time would decrease");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid8_q && active8_q && no_wrap_reject |-> next_if_reject >= tat8_q)
  else $error("bucket arrival time would decrease");

  // Check that only an accepted commit writes the table
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_o |-> $past(
      accept_i && valid9_q && active9_q
  ))
  else $error("bucket written without an accepted commit");
`endif

endmodule
