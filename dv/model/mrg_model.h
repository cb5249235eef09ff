/* Merenguix-PTR reference model */
#ifndef MRG_MODEL_H
#define MRG_MODEL_H

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define MRG_HAVE_SVDPI 1
#endif
#endif

#ifndef MRG_HAVE_SVDPI
#include <stdint.h>
#ifndef INCLUDED_SVDPI
typedef uint32_t svBitVecVal;
#endif
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Reset and build: 0 small, 1 large. Clears every piece of state. Called at start and at every reset. */
void mrg_model_init(int build);

/* Inputs, each stamped with its cycle (the arrival cycle A, or W for a register write).
   Calls come in non-decreasing cycle order. beats: 256 bits, beat 0 in bits [63:0] ... beat 3 in [255:192]
   (beats not received are zero); nbeats: number of beats the message had (may be < 4 or > 4);
   keep_ok: 1 if tkeep was all ones on every beat. time_ns and kill are time_ns and kill_i sampled in cycle A.
   For an order A is the tlast transfer cycle, or the end of the hold for a held tlast (see mrg_model_order_hold).
   Every order message is passed, legs included: the model follows the leg sequence of each lane itself, holds
   legs, forms group, broken-sequence and timeout units and predicts one outcome per message. Every report message
   is passed as well, outside fills (type 0x26) included, and every market-data message, statuses (type 0x32)
   included. */
void mrg_model_order(int lane, long long cycle, const svBitVecVal *beats, int nbeats, int keep_ok, long long time_ns, int kill_in);
void mrg_model_report(int lane, long long cycle, const svBitVecVal *beats, int nbeats, int keep_ok);
void mrg_model_md(int lane, long long cycle, const svBitVecVal *beats, int nbeats, int keep_ok);

/* A completed AXI4-Lite write (any register, staging or commit or CTRL), with W = cycle before bvalid first rose. */
void mrg_model_write(long long cycle_w, int addr, int data);

/* All inputs of cycles <= cycle have been given: process everything that is now determined. */
void mrg_model_advance(long long cycle);

/* Pop the next expected output message of (lane, stream: 0 ord_out, 1 rej_out). Returns 1 and fills beats (256 bits)
   and arrival_cycle, or 0 if none is determined yet. arrival_cycle is A + 4i for outcome i of a unit with arrival A,
   so the first beat is due in arrival_cycle + 20 whenever the output was ready. For a single message it is the
   message's own arrival. */
int mrg_model_expect(int lane, int stream, svBitVecVal *beats, long long *arrival_cycle);

/* Number of expected outputs already determined but not yet popped, all lanes and streams. */
int mrg_model_pending(void);

/* Expected counter value (index as in the Counters table, 8 to 11 for the group counters, 12 and 13 for the
   outside fills, 14 and 15 for the status messages and 32 + c for REJECT_c with c up to 30), for a quiescent
   block. */
long long mrg_model_counter(int index);

/* Counter value that a read of its low word accepted in cycle returns: every increment that took effect before
   cycle, none that takes effect in it or later. An order unit counts at its commit, a report at its commit or,
   when malformed, at its tlast, and market data at its merge or, when malformed, at its tlast. Valid once
   mrg_model_advance(cycle) has been called, and for cycles at most 1,024 before the latest one advanced. */
long long mrg_model_counter_at(int index, long long cycle);

/* Start a counter from a given value, as a testbench does that deposits it into the design's counter storage
   while the block is quiet. The counter then counts on from that value modulo 2^64. */
void mrg_model_counter_set(int index, long long value);

/* Pop the next band write in merge order: instrument, valid, low, high and the cycle U+34 at which it is written.
   Returns 0 if none. A band written not valid has low and high zero. */
int mrg_model_band_write(int *instrument, int *valid, int *low, int *high, long long *cycle);

/* Limit-up and limit-down plan.

   mrg_model_plan_write: pops the next plan-entry write in merge order, from a status or from a re-band operation
   of an instrument whose last status is AUCTION: instrument, state (1 NONE, 2 CONTINUOUS, 3 AUCTION, 4 HALTED),
   low and high edges as 32-bit values, and the cycle U+34 from which orders see it. Returns 0 if none. The edges
   are zero in NONE and HALTED.

   mrg_model_plan_state: state of the instrument's last well-formed status (0 UNKNOWN, as after every reset), for a
   quiescent model.

   mrg_model_vol_gap: the gap flag of the instrument's volatility state, for a quiescent model. */
int mrg_model_plan_write(int *instrument, int *state, int *low, int *high, long long *cycle);
int mrg_model_plan_state(int instrument);
int mrg_model_vol_gap(int instrument);

/* Multi-leg orders.

   mrg_model_order_ready: ord_in_tready of every lane (bit l for lane l) as sampled at the edge that ends cycle.
   Call it once per cycle from the first cycle after the initialization, after that cycle's mrg_model_order calls
   and before mrg_model_advance(cycle). The leg timeout counts only cycles reported with the lane's bit high, so
   after the first call a cycle that is never reported counts as tready low. A testbench that never calls it gets
   tready taken as high in every cycle, which is exact while ord_out_tready and rej_out_tready stay high. The
   mode is cleared by mrg_model_init.

   mrg_model_order_hold: Ap + 4k for the lane's latest arrival Ap (a message or a timeout expiry), with k as in
   the ingress rule of Streams. The lane takes no fourth beat of a message before that cycle. A tlast transferred
   on the lane in cycle t, which before it can only be a runt's, arrives in max(t, returned value), and
   mrg_model_order must then be called with that arrival cycle. Call it in cycle t after mrg_model_advance(t - 1)
   and after the mrg_model_order_ready call of t - 1, so that a timeout in t - 1 is known.

   mrg_model_expect_info: describes, without popping, the output that mrg_model_expect(lane, stream) pops next:
   the arrival A of its unit, the arrival of its own message (a held leg's own tlast arrival, from which it counts
   as in flight for the egress credit), its outcome index i and the unit's number of outcomes. It is written into
   its egress buffer at the end of cycle A + 18 + 4i. Returns 0 if none.

   mrg_model_group_open: STATUS.GROUP_OPEN for cycle (a group open on some lane), valid once
   mrg_model_advance(cycle) has been called.

   mrg_model_leg_free: LEG_FREE for a read accepted in cycle, the free leg records as a group committing in that
   cycle counts them. Valid once mrg_model_advance(cycle - 11) has been called. */
void mrg_model_order_ready(long long cycle, int ready_mask);
long long mrg_model_order_hold(int lane, long long cycle);
int mrg_model_expect_info(int lane, int stream, long long *unit_arrival, long long *message_arrival, int *index,
                          int *outcomes);
int mrg_model_group_open(long long cycle);
int mrg_model_leg_free(long long cycle);

/* Query helpers for tests: open buy/sell reservation and position of an account, and whether an ID is open. */
long long mrg_model_open_buy(int account);
long long mrg_model_open_sell(int account);
long long mrg_model_position(int account);
int mrg_model_is_open(long long id);

/* Positions across venues.

   mrg_model_sec_open_buy, mrg_model_sec_open_sell, mrg_model_sec_position: open buy and open sell in shares and
   the signed position in shares of a security, for a quiescent block (every event given so far applied). Zero
   for a security at or above the build's count.

   mrg_model_sec_snapshot: the share snapshot that the latest SEC_READ loaded (field 0 position, 1 open buy,
   2 open sell), as SEC_POSITION, SEC_OPEN_BUY and SEC_OPEN_SELL read it. The SEC_READ is the one given to
   mrg_model_write with its W. The snapshot counts every order commit with C <= W - 4 and every report or outside
   fill with R <= W - 21. Valid once mrg_model_advance(W - 15) has been called, and for a W at most 1,024 cycles
   before the latest cycle advanced. Zero after reset and for an index at or above the build's count. */
long long mrg_model_sec_open_buy(int security);
long long mrg_model_sec_open_sell(int security);
long long mrg_model_sec_position(int security);
long long mrg_model_sec_snapshot(int field);

/* Self-trade prevention.

   mrg_model_stp_snapshot: the register value of STP_PRICE_k (word 0) or STP_LEVEL_k (word 1) for slot k as the
   latest STP_READ loaded it. The STP_READ is the one given to mrg_model_write with its W, of the STP_INDEX last
   written before it. The snapshot counts every order commit with C <= W - 4 and every report with R <= W - 21,
   and a free slot reads zero in both words. Valid once mrg_model_advance(W - 15) has been called, and for a W at
   most 1,024 cycles before the latest cycle advanced.

   mrg_model_stp_live: live count of slot k of an instrument after every event applied so far, report removals
   included from their commit R + 9.

   mrg_model_stp_tag: group (field 0), side (1, sell) or price (2) of slot k of an instrument, or 0 when the slot
   is free. */
long long mrg_model_stp_snapshot(int slot, int word);
int mrg_model_stp_live(int instrument, int slot);
int mrg_model_stp_tag(int instrument, int slot, int field);

#ifdef __cplusplus
}
#endif

#endif
