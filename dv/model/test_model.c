/* Reference model directed tests */
#include <stdio.h>
#include <inttypes.h>

#include "mrg_model.c"

static int passed, failed;
static long long now;
static long long reject_count[31], accept_count;

static void check(int ok, const char *name)
{
    if (ok) {
        passed++;
    } else {
        failed++;
        printf("  FAIL %s\n", name);
    }
}

/* Advance past the current cycle */
static void next(long long cycles)
{
    mrg_model_advance(now + cycles - 1);
    now += cycles;
}

static void reg(int addr, uint32_t data)
{
    mrg_model_write(now, addr, (int)data);
    next(1);
}

static void pack(svBitVecVal *words, const uint64_t *beat)
{
    for (int i = 0; i < 4; i++) {
        words[2 * i] = (svBitVecVal)beat[i];
        words[2 * i + 1] = (svBitVecVal)(beat[i] >> 32);
    }
}

/* Order stimulus */
typedef struct {
    long long arrival;
    uint64_t beat[4];
} sent_t;

static sent_t send(int type, int sell, int session, int account, int instrument, uint32_t price, uint32_t qty,
                   uint64_t id, int nbeats, int keep_ok, long long time_ns, int kill)
{
    sent_t s;
    svBitVecVal words[8];
    s.arrival = now;
    s.beat[0] = (uint64_t)type | ((uint64_t)sell << 8) | ((uint64_t)session << 16) | ((uint64_t)account << 32) |
                ((uint64_t)instrument << 48);
    s.beat[1] = (uint64_t)price | ((uint64_t)qty << 32);
    s.beat[2] = id;
    s.beat[3] = 0x5555000000000000ULL | (uint64_t)now;
    for (int i = nbeats; i < 4; i++)
        s.beat[i] = 0;
    pack(words, s.beat);
    mrg_model_order(0, now, words, nbeats, keep_ok, time_ns, kill);
    return s;
}

static sent_t order_full(int type, int sell, int session, int account, int instrument, uint32_t price, uint32_t qty,
                         uint64_t id, int nbeats, int keep_ok, long long time_ns, int kill)
{
    sent_t s = send(type, sell, session, account, instrument, price, qty, id, nbeats, keep_ok, time_ns, kill);
    next(4);
    return s;
}

static sent_t order(int type, int sell, int account, int instrument, uint32_t price, uint32_t qty, uint64_t id)
{
    return order_full(type, sell, 0, account, instrument, price, qty, id, 4, 1, 0, 0);
}

/* Pop the outcome of one message and return its reason, 0 for accept */
static int outcome(const sent_t *s, const char *name)
{
    svBitVecVal words[8];
    long long arrival;

    for (int tries = 0; tries < 64; tries++) {
        fifo_t *accepts = &model.outputs[0][0];
        fifo_t *rejects = &model.outputs[0][1];
        output_t *a = (output_t *)fifo_peek(accepts);
        output_t *r = (output_t *)fifo_peek(rejects);
        int stream = (a && a->arrival == s->arrival) ? 0 : (r && r->arrival == s->arrival) ? 1 : -1;
        if (stream < 0) {
            next(1);
            continue;
        }
        mrg_model_expect(0, stream, words, &arrival);
        uint64_t beat[4];
        for (int i = 0; i < 4; i++)
            beat[i] = (uint64_t)words[2 * i] | ((uint64_t)words[2 * i + 1] << 32);
        if (stream == 0) {
            check(memcmp(beat, s->beat, sizeof(beat)) == 0, name);
            accept_count++;
            return 0;
        }
        int type = (int)(s->beat[0] & 0xFF);
        int reason = (int)((beat[0] >> 24) & 0xFF);
        uint64_t code = (type >= 1 && type <= 4) ? (uint64_t)(0x80 | type) : 0x80;
        uint64_t expect0 = (s->beat[0] & ~0xFF0000FFULL) | code | ((uint64_t)reason << 24);
        check(beat[0] == expect0 && beat[1] == s->beat[1] && beat[2] == s->beat[2] && beat[3] == s->beat[3], name);
        if (reason >= 1 && reason <= 30)
            reject_count[reason]++;
        return reason;
    }
    check(0, name);
    return -1;
}

static void expect_reason(const sent_t *s, int reason, const char *name)
{
    int got = outcome(s, name);
    if (got != reason)
        printf("  %s: reason %d, expected %d\n", name, got, reason);
    check(got == reason, name);
}

/* Report and market-data stimulus */
static long long reports_applied, reports_unknown, reports_unexpected, reports_malformed, md_applied;

static void report_full(int type, int request, uint32_t price, uint32_t qty, uint64_t id, int nbeats)
{
    uint64_t beat[4] = {(uint64_t)type | ((uint64_t)request << 8), (uint64_t)price | ((uint64_t)qty << 32), id, 0};
    svBitVecVal words[8];
    pack(words, beat);
    mrg_model_report(0, now, words, nbeats, 1);
}

static void report(int type, int request, uint32_t price, uint32_t qty, uint64_t id)
{
    report_full(type, request, price, qty, id, 4);
    next(4);
}

static void md(int type, int instrument, uint32_t price, uint32_t other)
{
    uint64_t beat[4] = {(uint64_t)type | ((uint64_t)instrument << 48), (uint64_t)price | ((uint64_t)other << 32), 0, 0};
    svBitVecVal words[8];
    pack(words, beat);
    mrg_model_md(0, now, words, 4, 1);
}

static void drain_bands(void)
{
    int instrument, valid, low, high;
    long long cycle;
    while (mrg_model_band_write(&instrument, &valid, &low, &high, &cycle))
        ;
}

/* Return the last band write for an instrument among those queued */
static int last_band(int instrument, int *valid, uint32_t *low, uint32_t *high, long long *cycle)
{
    int found = 0, ins, v, lo, hi;
    long long c;
    while (mrg_model_band_write(&ins, &v, &lo, &hi, &c)) {
        if (ins == instrument) {
            found = 1;
            *valid = v;
            *low = (uint32_t)lo;
            *high = (uint32_t)hi;
            *cycle = c;
        }
    }
    return found;
}

/* Configuration helpers */
static void set_class(int index, int k, int factor, int min_width, int max_width)
{
    reg(0x0300, index);
    reg(0x0304, k);
    reg(0x0308, factor);
    reg(0x030C, min_width);
    reg(0x0310, max_width);
    reg(0x0314, 1);
}

static void set_instrument(int index, int flags, int tick, uint32_t max_qty, uint64_t max_notional)
{
    reg(0x0100, index);
    reg(0x0104, flags);
    reg(0x0108, tick);
    reg(0x010C, max_qty);
    reg(0x0110, (uint32_t)max_notional);
    reg(0x0114, (uint32_t)(max_notional >> 32));
    reg(0x0118, 1);
}

static void set_account(int index, uint64_t open_buy, uint64_t open_sell, uint64_t max_long, uint64_t max_short,
                        uint32_t interval, uint32_t burst)
{
    uint64_t limits[4] = {open_buy, open_sell, max_long, max_short};
    reg(0x0200, index);
    for (int i = 0; i < 4; i++) {
        reg(0x0208 + 8 * i, (uint32_t)limits[i]);
        reg(0x020C + 8 * i, (uint32_t)(limits[i] >> 32));
    }
    reg(0x0228, interval);
    reg(0x022C, burst);
    reg(0x0230, 1);
}

static void set_session(int index, uint32_t interval, uint32_t burst)
{
    reg(0x0400, index);
    reg(0x0404, interval);
    reg(0x0408, burst);
    reg(0x040C, 1);
}

/* Find IDs that share all sixteen candidate slots */
static int same_slot_ids(uint64_t base, uint64_t *ids, int count)
{
    uint64_t rows[52];
    int pivot_col[52];
    int nrows = 0;

    for (int b = 0; b < 4; b++)
        for (int j = 0; j < model.cfg.set_bits; j++)
            rows[nrows++] = hash_mask[b][j];

    /* Reduce the mask rows over GF(2) */
    int rank = 0;
    uint64_t pivots = 0;
    for (int col = 63; col >= 0 && rank < nrows; col--) {
        int sel = -1;
        for (int r = rank; r < nrows; r++)
            if ((rows[r] >> col) & 1) {
                sel = r;
                break;
            }
        if (sel < 0)
            continue;
        uint64_t tmp = rows[sel];
        rows[sel] = rows[rank];
        rows[rank] = tmp;
        for (int r = 0; r < nrows; r++)
            if (r != rank && ((rows[r] >> col) & 1))
                rows[r] ^= rows[rank];
        pivot_col[rank] = col;
        pivots |= 1ULL << col;
        rank++;
    }

    /* Build kernel vectors from free columns */
    uint64_t kernel[64];
    int nkernel = 0;
    for (int col = 0; col < 64 && nkernel < 64; col++) {
        if ((pivots >> col) & 1)
            continue;
        uint64_t v = 1ULL << col;
        for (int r = 0; r < rank; r++)
            if ((rows[r] >> col) & 1)
                v |= 1ULL << pivot_col[r];
        kernel[nkernel++] = v;
    }
    for (int i = 0; i < count; i++) {
        uint64_t id = base;
        for (int bit = 0; bit < nkernel; bit++)
            if ((i >> bit) & 1)
                id ^= kernel[bit];
        ids[i] = id;
    }
    return nkernel;
}

/* Multi-leg stimulus */
static long long group_accepts, group_rejects[31];

static sent_t send_on(int lane, uint64_t beat0, uint32_t price, uint32_t qty, uint64_t id, int nbeats, int keep_ok,
                      long long time_ns, int kill)
{
    sent_t s;
    svBitVecVal words[8];
    s.arrival = now;
    s.beat[0] = beat0;
    s.beat[1] = (uint64_t)price | ((uint64_t)qty << 32);
    s.beat[2] = id;
    s.beat[3] = 0x6666000000000000ULL | ((uint64_t)lane << 40) | (uint64_t)now;
    for (int i = nbeats; i < 4; i++)
        s.beat[i] = 0;
    pack(words, s.beat);
    mrg_model_order(lane, now, words, nbeats, keep_ok, time_ns, kill);
    return s;
}

static uint64_t leg_beat0(int index, int count, int sell, int session, int account, int instrument)
{
    return 4 | ((uint64_t)sell << 8) | ((uint64_t)index << 9) | ((uint64_t)count << 11) | ((uint64_t)session << 16) |
           ((uint64_t)account << 32) | ((uint64_t)instrument << 48);
}

static uint64_t single_beat0(int type, int sell, int account, int instrument)
{
    return (uint64_t)type | ((uint64_t)sell << 8) | ((uint64_t)account << 32) | ((uint64_t)instrument << 48);
}

/* Leg on lane 0, session 0, at the current cycle */
static sent_t leg(int index, int count, int sell, int account, int instrument, uint32_t price, uint32_t qty,
                  uint64_t id)
{
    return send_on(0, leg_beat0(index, count, sell, 0, account, instrument), price, qty, id, 4, 1, 0, 0);
}

/* Pop outcome index of the unit with arrival unit_a on a lane and check stream, reason, due cycle and beats */
static void expect_leg(int lane, const sent_t *s, long long unit_a, int index, int reason, const char *name)
{
    int stream = reason ? 1 : 0;
    for (int tries = 0; tries < 80; tries++) {
        long long a, own;
        int i, outcomes;
        if (!mrg_model_expect_info(lane, stream, &a, &own, &i, &outcomes)) {
            if (mrg_model_expect_info(lane, 1 - stream, &a, &own, &i, &outcomes) && a <= unit_a) {
                svBitVecVal w[8];
                long long c;
                mrg_model_expect(lane, 1 - stream, w, &c);
                printf("  %s: outcome on the other output, reason %d\n", name, (int)((w[0] >> 24) & 0xFF));
                check(0, name);
                return;
            }
            next(1);
            continue;
        }
        svBitVecVal words[8];
        long long arrival;
        mrg_model_expect(lane, stream, words, &arrival);
        uint64_t beat[4];
        for (int k = 0; k < 4; k++)
            beat[k] = (uint64_t)words[2 * k] | ((uint64_t)words[2 * k + 1] << 32);
        uint64_t want[4];
        memcpy(want, s->beat, sizeof(want));
        if (reason) {
            int type = (int)(want[0] & 0xFF);
            uint64_t code = (type >= 1 && type <= 4) ? (uint64_t)(0x80 | type) : 0x80;
            want[0] = (want[0] & ~0xFF0000FFULL) | code | ((uint64_t)reason << 24);
            group_rejects[reason]++;
        } else {
            group_accepts++;
        }
        int ok = memcmp(beat, want, sizeof(want)) == 0 && a == unit_a && i == index &&
                 arrival == unit_a + 4LL * index && own == s->arrival;
        if (!ok)
            printf("  %s: unit %lld index %d arrival %lld reason %d, expected unit %lld index %d reason %d\n", name,
                   a, i, arrival, (int)((beat[0] >> 24) & 0xFF), unit_a, index, reason);
        check(ok, name);
        return;
    }
    printf("  %s: no outcome\n", name);
    check(0, name);
}

/* Two-leg group on lane 0 with legs four cycles apart, returning the unit arrival */
static long long pair(sent_t *g, int sell0, int sell1, int account, int instrument, uint32_t price0, uint32_t qty0,
                      uint32_t price1, uint32_t qty1, uint64_t id)
{
    g[0] = leg(0, 2, sell0, account, instrument, price0, qty0, id);
    next(4);
    g[1] = leg(1, 2, sell1, account, instrument, price1, qty1, id);
    long long a = now;
    next(4);
    return a;
}

static void expect_pair(const sent_t *g, long long a, int reason, const char *name)
{
    expect_leg(0, &g[0], a, 0, reason, name);
    expect_leg(0, &g[1], a, 1, reason, name);
}

static void report_leg(int type, int request, int index, uint32_t price, uint32_t qty, uint64_t id)
{
    uint64_t beat[4] = {(uint64_t)type | ((uint64_t)request << 8) | ((uint64_t)index << 16),
                        (uint64_t)price | ((uint64_t)qty << 32), id, 0};
    svBitVecVal words[8];
    pack(words, beat);
    mrg_model_report(0, now, words, 4, 1);
    next(4);
}

static long long counter_mark[64];

static void mark_counters(void)
{
    for (int i = 0; i < 64; i++)
        counter_mark[i] = mrg_model_counter(i);
}

static long long delta(int index) { return mrg_model_counter(index) - counter_mark[index]; }

static void set_timeout(uint32_t value)
{
    reg(0x0028, value);
    next(3);
}

static void test_groups_small(void)
{
    sent_t g[4], s;
    long long a, a0;

    printf("groups: setup\n");
    mrg_model_init(0);
    now = 100;
    check(mrg_model_leg_free(now) == 1024, "every leg record free after reset");
    set_class(0, 4, 0x300, 0, 50);
    set_instrument(5, 0x01, 1, 1000, 50000);
    set_instrument(6, 0x01, 2, 1000, 1000000);
    set_instrument(7, 0x03, 1, 1000, 50000);
    set_instrument(9, 0x01, 65535, 0xFFFFFFFFu, 0x7FFFFFFFFFFFFFFFULL);
    set_instrument(10, 0x01, 0, 1000, 1000000);
    set_account(3, 1000000, 1000000, 10000000, 10000000, 0, 0);
    set_account(4, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0, 0);
    md(0x31, 5, 100, 102);
    md(0x31, 6, 200, 200);
    md(0x31, 8, 100, 100);
    md(0x31, 9, 0x80000000u, 0x80000000u);
    md(0x31, 10, 100, 100);
    next(40);
    mark_counters();

    /* Timing of a group: legs in 100 and 104, issue 106, commit 115, outcomes 124 and 128 */
    /* Interface specification, Timing of a group */
    printf("groups: timing of a group\n");
    now = 1000;
    g[0] = leg(0, 2, 0, 3, 5, 100, 10, 0x100);
    check(mrg_model_order_hold(0, 1001) == 1004, "leg that leaves the group open paces by 4");
    next(4);
    g[1] = leg(1, 2, 1, 3, 6, 200, 5, 0x100);
    check(mrg_model_order_hold(0, 1005) == 1012, "group of two paces the next tlast to A + 8");
    now = 1005;
    next(4);
    check(mrg_model_is_open(0x100) && lookup(0x100)->last_applied == 1015, "group opened in C = A + 11");
    check(!mrg_model_group_open(1000) && mrg_model_group_open(1001) && mrg_model_group_open(1004) &&
              !mrg_model_group_open(1005),
          "GROUP_OPEN after leg 0 up to the unit arrival");
    check(mrg_model_leg_free(1015) == 1024 && mrg_model_leg_free(1016) == 1023, "LEG_FREE falls after the commit");
    expect_pair(g, 1004, 0, "group outcomes from A + 20, four cycles apart");
    check(mrg_model_open_buy(3) == 1000 && mrg_model_open_sell(3) == 2000, "group reserves both sides");
    check(delta(0) == 2 && delta(8) == 1, "ORD_ACCEPTED per leg, GRP_ACCEPTED once");

    /* Lane sequence */
    /* Interface specification, Lane sequence and Units */
    printf("groups: lane sequence\n");
    mark_counters();
    s = leg(1, 2, 0, 3, 5, 100, 1, 0x200);
    a = now;
    check(mrg_model_order_hold(0, a + 1) == a + 4, "stray leg paces by 4");
    next(4);
    expect_leg(0, &s, a, 0, 21, "stray leg on an idle lane");
    s = leg(0, 5, 0, 3, 5, 100, 1, 0x201);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 2, "leg 0 with count 5 is a single FIELD");
    s = leg(0, 1, 0, 3, 5, 100, 1, 0x202);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 2, "leg 0 with count 1 is a single FIELD");
    g[0] = leg(0, 3, 0, 3, 5, 100, 1, 0x203);
    next(4);
    s = send_on(0, single_beat0(1, 0, 3, 5), 100, 1, 0x204, 4, 1, 0, 0);
    a = now;
    check(mrg_model_order_hold(0, a + 1) == a + 8, "broken unit of two paces by 8");
    next(8);
    expect_leg(0, &g[0], a, 0, 21, "held leg of a broken sequence");
    expect_leg(0, &s, a, 1, 21, "new order that breaks a sequence");
    check(!mrg_model_is_open(0x204), "breaking new order not applied");

    /* Leg 0 of another group breaks the sequence, its leg 1 is then stray */
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x205);
    next(4);
    g[1] = leg(0, 2, 0, 3, 5, 100, 1, 0x206);
    a = now;
    next(8);
    g[2] = leg(1, 2, 0, 3, 5, 100, 1, 0x206);
    a0 = now;
    next(4);
    expect_leg(0, &g[0], a, 0, 21, "leg 0 broken by another leg 0");
    expect_leg(0, &g[1], a, 1, 21, "another leg 0 breaks the sequence");
    expect_leg(0, &g[2], a0, 0, 21, "remaining leg of the broken group");

    /* Each header field that must match */
    static const char *const field_name[5] = {"session differs", "account differs", "ID differs", "count differs",
                                              "index skipped"};
    for (int f = 0; f < 5; f++) {
        g[0] = send_on(0, leg_beat0(0, 3, 0, 1, 3, 5), 100, 1, 0x210, 4, 1, 0, 0);
        next(4);
        uint64_t b0 = leg_beat0(f == 4 ? 2 : 1, f == 3 ? 4 : 3, 0, f == 0 ? 2 : 1, f == 1 ? 4 : 3, 5);
        g[1] = send_on(0, b0, 100, 1, f == 2 ? 0x211 : 0x210, 4, 1, 0, 0);
        a = now;
        next(8);
        expect_leg(0, &g[0], a, 0, 21, field_name[f]);
        expect_leg(0, &g[1], a, 1, 21, field_name[f]);
    }

    /* Faults of a leg's own take their place */
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x220);
    next(4);
    g[1] = send_on(0, leg_beat0(1, 2, 0, 0, 3, 5), 100, 1, 0x220, 3, 1, 0, 0);
    a = now;
    next(8);
    expect_pair(g, a, 1, "three-beat leg rejects the group MALFORMED");
    g[0] = send_on(0, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0x221, 4, 0, 0, 0);
    next(4);
    g[1] = leg(1, 2, 0, 3, 5, 0, 1, 0x221);
    a = now;
    next(8);
    expect_pair(g, a, 1, "tkeep fault on leg 0 below FIELD on leg 1");
    a = pair(g, 0, 0, 3, 2048, 100, 1, 100, 1, 0x222);
    expect_pair(g, a, 2, "instrument out of range");

    /* Kill during a broken sequence */
    g[0] = send_on(0, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0x223, 4, 1, 0, 1);
    next(4);
    g[1] = send_on(0, single_beat0(2, 0, 3, 5), 0, 0, 0x100, 4, 1, 0, 1);
    a = now;
    next(8);
    expect_leg(0, &g[0], a, 0, 21, "kill during a broken sequence");
    expect_leg(0, &g[1], a, 1, 21, "cancel that breaks a sequence");
    check(delta(10) == 10 && delta(9) == 3 && delta(8) == 0 && delta(11) == 0, "GRP_BROKEN and GRP_REJECTED");
    check(delta(32 + 21) == 18 && delta(32 + 1) == 4 && delta(32 + 2) == 4, "REJECT_c per leg");

    /* Per-leg collar and fat-finger */
    /* Interface specification, Multi-leg orders and Reject reasons */
    printf("groups: collar and fat-finger per leg\n");
    a = pair(g, 0, 0, 3, 5, 100, 1, 152, 1, 0x300);
    expect_pair(g, a, 11, "leg 1 above the band");
    a = pair(g, 0, 0, 3, 5, 100, 1001, 50, 1, 0x301);
    expect_pair(g, a, 11, "lowest of MAX_QTY and PRICE_BAND across legs");
    a = pair(g, 0, 1, 3, 5, 100, 501, 100, 1, 0x302);
    expect_pair(g, a, 13, "leg notional above the instrument maximum");
    g[0] = leg(0, 2, 0, 3, 7, 100, 1, 0x303);
    next(4);
    g[1] = send_on(0, leg_beat0(1, 2, 0, 0, 3, 5), 100, 1, 0x303, 4, 1, 0, 1);
    a = now;
    next(8);
    expect_pair(g, a, 3, "kill on the last leg below RESTRICTED on leg 0");

    /* Leg 0 sees instrument 8 invalid, leg 1 sees the commit of W + 3 */
    mrg_model_write(now, 0x0100, 8);
    mrg_model_write(now + 1, 0x0104, 0x01);
    mrg_model_write(now + 2, 0x0108, 1);
    mrg_model_write(now + 3, 0x010C, 1000);
    mrg_model_write(now + 4, 0x0110, 1000000);
    mrg_model_write(now + 5, 0x0114, 0);
    next(6);
    g[0] = leg(0, 2, 0, 3, 8, 100, 1, 0x304);
    mrg_model_write(now + 1, 0x0118, 1);
    next(4);
    g[1] = leg(1, 2, 0, 3, 8, 100, 1, 0x304);
    a = now;
    next(8);
    expect_pair(g, a, 4, "instrument record at each leg's own arrival");
    a = pair(g, 0, 0, 3, 8, 100, 1, 100, 1, 0x305);
    expect_pair(g, a, 0, "both legs after the commit");

    /* Reason priority */
    /* Interface specification, Reject reasons and Open-order table */
    printf("groups: reason priority\n");
    s = send_on(0, single_beat0(1, 0, 3, 5), 100, 1, 0x400, 4, 1, 0, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 0, "single order for duplicates");
    a = pair(g, 0, 0, 3, 5, 100, 1, 152, 1, 0x400);
    expect_pair(g, a, 6, "DUPLICATE below the lane PRICE_BAND");
    g[0] = send_on(0, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0x400, 4, 1, 0, 1);
    next(4);
    g[1] = leg(1, 2, 0, 3, 5, 100, 1, 0x400);
    a = now;
    next(8);
    expect_pair(g, a, 3, "KILL below DUPLICATE");
    s = send_on(0, single_beat0(1, 0, 3, 5), 100, 1, 0x305, 4, 1, 0, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 6, "new order with the ID of an open group");
    s = send_on(0, single_beat0(3, 1, 4, 6), 200, 1, 0x305, 4, 1, 0, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 23, "replace of a group, no MISMATCH");
    s = send_on(0, single_beat0(3, 0, 3, 5), 152, 1, 0x305, 4, 1, 0, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 11, "replace of a group outside the band");
    s = send_on(0, single_beat0(3, 0, 3, 5), 100, 1, 0x305, 4, 1, 0, 1);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 3, "replace of a group under kill");
    check(mrg_model_is_open(0x305) && lookup(0x305)->group && !lookup(0x305)->cancel_pending,
          "rejected replace changes nothing");

    /* Group totals */
    /* Interface specification, Notional and collar */
    printf("groups: totals\n");
    a = pair(g, 0, 0, 4, 9, 0x80000000u, 40000, 0x80000000u, 40000, 0x500);
    expect_pair(g, a, 13, "buy total reaches 2^63");
    a = pair(g, 1, 1, 4, 9, 0x80000000u, 40000, 0x80000000u, 40000, 0x501);
    expect_pair(g, a, 13, "sell total reaches 2^63");
    a = pair(g, 0, 1, 4, 9, 0x80000000u, 40000, 0x80000000u, 40000, 0x502);
    expect_pair(g, a, 0, "one leg on each side fits");
    check(mrg_model_open_buy(4) == 5629413634867200000LL && mrg_model_open_sell(4) == 5629413634867200000LL,
          "2^31 x 65535 x 40000 on each side");
    a = pair(g, 0, 1, 4, 9, 0x80000000u, 70000, 0x80000000u, 1, 0x503);
    expect_pair(g, a, 13, "leg notional not below 2^63");

    /* Throttles take n tokens */
    /* Interface specification, Throttles, and Design review, finding 23 */
    printf("groups: throttles with n tokens\n");
    set_session(2, 1000, 0);
    set_account(5, 1000000, 1000000, 10000000, 10000000, 100, 250);
    g[0] = send_on(0, leg_beat0(0, 3, 0, 2, 3, 5), 100, 1, 0x600, 4, 1, 0, 0);
    next(4);
    g[1] = send_on(0, leg_beat0(1, 3, 0, 2, 3, 5), 100, 1, 0x600, 4, 1, 0, 0);
    next(4);
    g[2] = send_on(0, leg_beat0(2, 3, 0, 2, 3, 5), 100, 1, 0x600, 4, 1, 10000, 0);
    a = now;
    next(12);
    for (int i = 0; i < 3; i++)
        expect_leg(0, &g[i], a, i, 0, "three tokens at the last leg's time");
    s = send_on(0, single_beat0(1, 0, 3, 5) | (2 << 16), 100, 1, 0x601, 4, 1, 12999, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 14, "single before TAT 13000");
    s = send_on(0, single_beat0(1, 0, 3, 5) | (2 << 16), 100, 1, 0x602, 4, 1, 13000, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 0, "single at TAT 13000");
    g[0] = send_on(0, leg_beat0(0, 2, 0, 2, 3, 5), 100, 1, 0x603, 4, 1, 14500, 0);
    next(4);
    g[1] = send_on(0, leg_beat0(1, 2, 0, 2, 3, 5), 100, 1, 0x603, 4, 1, 14500, 0);
    a = now;
    next(8);
    expect_pair(g, a, 14, "two tokens need TAT + T <= t");
    g[0] = send_on(0, leg_beat0(0, 2, 0, 2, 3, 5), 100, 1, 0x604, 4, 1, 15000, 0);
    next(4);
    g[1] = send_on(0, leg_beat0(1, 2, 0, 2, 3, 5), 100, 1, 0x604, 4, 1, 15000, 0);
    a = now;
    next(8);
    expect_pair(g, a, 0, "two tokens at TAT + T = t");
    check(model.session_tat[2] == 17000, "session TAT advanced by 2T");

    /* Account bucket with tolerance */
    static const int acc_count[4] = {4, 4, 2, 2};
    static const long long acc_time[4] = {21000, 21000, 21249, 21250};
    static const int acc_reason[4] = {0, 15, 15, 0};
    for (int k = 0; k < 4; k++) {
        for (int i = 0; i < acc_count[k]; i++) {
            g[i] = send_on(0, leg_beat0(i, acc_count[k], 0, 0, 5, 5), 100, 1, 0x610 + (uint64_t)k, 4, 1,
                           acc_time[k], 0);
            a = now;
            next(4);
        }
        next(4 * acc_count[k] - 4);
        for (int i = 0; i < acc_count[k]; i++)
            expect_leg(0, &g[i], a, i, acc_reason[k], "account bucket with B = 250");
    }
    check(model.account_tat[5] == 21600, "account TAT 21400 then 21600");
    s = send_on(0, single_beat0(1, 0, 5, 5), 100, 1, 0x620, 4, 1, 21349, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 15, "single one below TAT - B");
    s = send_on(0, single_beat0(1, 0, 5, 5), 100, 1, 0x621, 4, 1, 21350, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 0, "single at TAT - B");

    /* Exposure on both sides */
    /* Interface specification, Exposure */
    printf("groups: exposure on both sides\n");
    set_account(6, 10000, 10000, 20000, 20000, 0, 0);
    set_account(7, 10000, 10000, 3000, 20000, 0, 0);
    set_account(8, 0, 10000, 0, 20000, 0, 0);
    a = pair(g, 0, 1, 6, 5, 100, 50, 100, 60, 0x700);
    expect_pair(g, a, 0, "buy 5000 and sell 6000");
    check(mrg_model_open_buy(6) == 5000 && mrg_model_open_sell(6) == 6000, "both sides reserved");
    a = pair(g, 0, 1, 6, 5, 100, 51, 100, 1, 0x701);
    expect_pair(g, a, 16, "open buy over by 100");
    a = pair(g, 0, 1, 6, 5, 100, 1, 100, 41, 0x702);
    expect_pair(g, a, 17, "open sell over by 100");
    a = pair(g, 0, 1, 7, 5, 100, 40, 100, 101, 0x703);
    expect_pair(g, a, 17, "OPEN_SELL below LONG");
    a = pair(g, 0, 1, 7, 5, 100, 40, 100, 1, 0x704);
    expect_pair(g, a, 18, "long on the buy leg");
    a = pair(g, 1, 1, 8, 5, 100, 10, 100, 10, 0x705);
    expect_pair(g, a, 0, "sell-only group skips the buy side");
    a = pair(g, 0, 1, 8, 5, 100, 1, 100, 10, 0x706);
    expect_pair(g, a, 16, "buy leg checked against a zero limit");

    /* A buy side of zero total is still checked against a limit lowered below the open buy */
    set_account(6, 1000, 10000, 20000, 20000, 0, 0);
    a = pair(g, 0, 1, 6, 10, 100, 1, 100, 1, 0x707);
    expect_pair(g, a, 16, "zero buy total under a lowered limit");

    /* Reports on a group */
    /* Interface specification, Execution reports, and Design review, finding 21 */
    printf("groups: reports\n");
    set_account(10, 1000000, 1000000, 10000000, 10000000, 0, 0);
    mark_counters();
    g[0] = leg(0, 2, 0, 10, 5, 100, 100, 0xA1);
    next(4);
    g[1] = leg(1, 2, 1, 10, 5, 100, 100, 0xA1);
    a = now;

    /* Report merged in A + 2 commits with the group in A + 11 and goes first */
    report_full(0x20, 0, 0, 0, 0xA1, 4);
    now = a + 1;
    report_leg(0x20, 0, 0, 0, 0, 0xA1);
    expect_pair(g, a, 0, "group for reports");
    check(delta(4) == 1 && delta(2) == 1, "report in the group's commit cycle is unknown, next applied");
    check(mrg_model_open_buy(10) == 10000 && mrg_model_open_sell(10) == 10000, "10000 on each side");
    report_leg(0x21, 0, 0, 100, 80, 0xA1);
    next(20);
    check(mrg_model_open_buy(10) == 2000 && mrg_model_position(10) == 8000, "partial 80 releases 8000");
    report_leg(0x21, 0, 0, 100, 30, 0xA1);
    next(20);
    check(mrg_model_open_buy(10) == 0 && mrg_model_position(10) == 11000, "overfill releases the last 2000");
    report_leg(0x22, 0, 0, 100, 5, 0xA1);
    next(20);
    check(mrg_model_open_buy(10) == 0 && mrg_model_position(10) == 11500 && lookup(0xA1) &&
              model.legs[lookup(0xA1)->record].done[0],
          "full fill after the remainder is gone");
    report_leg(0x21, 0, 0, 100, 1, 0xA1);
    report_leg(0x22, 0, 2, 100, 1, 0xA1);
    report_leg(0x21, 0, 255, 100, 1, 0xA1);
    report_leg(0x24, 0, 0, 0, 0, 0xA1);
    report_leg(0x25, 3, 0, 0, 0, 0xA1);
    report_leg(0x20, 0, 0, 0, 0, 0xA1);
    report_leg(0x25, 1, 0, 0, 0, 0xA1);
    next(20);
    check(delta(5) == 7 && delta(2) == 4, "done leg, leg index 2 and 255, replaced, replace and new rejects");
    report_leg(0x21, 0, 1, 100, 60, 0xA1);
    next(20);
    check(mrg_model_open_sell(10) == 4000 && mrg_model_position(10) == 5500, "sell leg partial 60");
    report_leg(0x22, 0, 1, 100, 30, 0xA1);
    long long r_close = now - 4 + 2;
    next(20);
    check(mrg_model_open_sell(10) == 0 && mrg_model_position(10) == 2500 && !mrg_model_is_open(0xA1),
          "short full fill releases 4000 and closes");
    check(mrg_model_leg_free(r_close + 11) == mrg_model_leg_free(r_close + 12) - 1, "record free from R + 12");
    report_leg(0x20, 0, 0, 0, 0, 0xA1);
    next(20);
    check(delta(4) == 2 && delta(2) == 6, "report after close is unknown");

    /* Overfill then cancel releases what every leg holds */
    a = pair(g, 0, 0, 10, 5, 100, 100, 100, 50, 0xA2);
    expect_pair(g, a, 0, "group for an overfill");
    report_leg(0x21, 0, 0, 100, 80, 0xA2);
    report_leg(0x21, 0, 0, 100, 30, 0xA2);
    next(20);
    check(mrg_model_open_buy(10) == 5000, "two partials release 10000 in all");
    report_leg(0x23, 0, 0, 0, 0, 0xA2);
    next(20);
    check(mrg_model_open_buy(10) == 0 && !mrg_model_is_open(0xA2), "cancelled releases leg 1");

    a = pair(g, 0, 0, 10, 5, 100, 100, 100, 50, 0xA3);
    expect_pair(g, a, 0, "group for a short full fill");
    report_leg(0x21, 0, 0, 100, 60, 0xA3);
    report_leg(0x22, 0, 0, 100, 30, 0xA3);
    next(20);
    check(mrg_model_open_buy(10) == 5000 && mrg_model_is_open(0xA3), "full fill 30 after 60 releases 4000");
    report_leg(0x25, 1, 0, 0, 0, 0xA3);
    report_leg(0x23, 0, 0, 0, 0, 0xA3);
    next(20);
    check(mrg_model_open_buy(10) == 0 && !mrg_model_is_open(0xA3), "reject of a live new is unexpected");

    a = pair(g, 0, 1, 10, 5, 100, 10, 100, 20, 0xA4);
    expect_pair(g, a, 0, "group for a rejected new");
    report_leg(0x25, 1, 0, 0, 0, 0xA4);
    next(20);
    check(mrg_model_open_buy(10) == 0 && mrg_model_open_sell(10) == 0 && !mrg_model_is_open(0xA4),
          "rejected new releases both sides");

    /* Cancels of a group */
    a = pair(g, 0, 1, 10, 5, 100, 10, 100, 20, 0xA5);
    expect_pair(g, a, 0, "group for cancels");
    for (int k = 0; k < 2; k++) {
        s = send_on(0, single_beat0(2, 0, 10, 5), 0, 0, 0xA5, 4, 1, 0, 0);
        a = now;
        next(4);
        expect_leg(0, &s, a, 0, k ? 9 : 0, k ? "second cancel pending" : "cancel of a group");
    }
    report_leg(0x25, 2, 0, 0, 0, 0xA5);
    s = send_on(0, single_beat0(2, 0, 10, 5), 0, 0, 0xA5, 4, 1, 0, 0);
    a = now;
    next(4);
    expect_leg(0, &s, a, 0, 0, "cancel after the rejected cancel");
    report_leg(0x23, 0, 0, 0, 0, 0xA5);
    next(20);
    check(!mrg_model_is_open(0xA5) && mrg_model_open_buy(10) == 0 && mrg_model_open_sell(10) == 0,
          "cancelled group closed");

    /* Timeout */
    /* Group release seen by orders issued from R + 16 (Visibility) */
    set_account(11, 1000, 1000, 10000000, 10000000, 0, 0);
    for (int k = 0; k < 2; k++) {
        a = pair(g, 0, 1, 11, 5, 100, 5, 100, 5, 0xA6 + (uint64_t)k);
        expect_pair(g, a, 0, "group for release visibility");
        long long ar = now;
        report_full(0x23, 0, 0, 0, 0xA6 + (uint64_t)k, 4);
        now = ar + 2 + 13 + k;
        s = send_on(0, single_beat0(1, 0, 11, 5), 100, 6, 0xA8 + (uint64_t)k, 4, 1, 0, 0);
        a = now;
        next(4);
        expect_leg(0, &s, a, 0, k ? 0 : 16, k ? "release seen at I = R + 16" : "release not seen at I = R + 15");
    }
    report_full(0x23, 0, 0, 0, 0xA9, 4);
    next(20);

    /* Interface specification, Timeout, and Design review, finding 20 */
    printf("groups: timeout\n");
    mark_counters();
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x800);
    a0 = now;
    next(1030);
    expect_leg(0, &g[0], a0 + 1024, 0, 21, "timeout after 1024 ready cycles");
    check(mrg_model_order_hold(0, a0 + 1100) == a0 + 1028, "timeout paces by its held legs");
    check(mrg_model_group_open(a0 + 1024) && !mrg_model_group_open(a0 + 1025), "GROUP_OPEN up to the expiry");
    check(delta(10) == 1 && delta(11) == 1, "GRP_BROKEN and GRP_TIMEOUT");
    check(mrg_model_counter_at(10, a0 + 1035) == counter_mark[10] &&
              mrg_model_counter_at(10, a0 + 1036) == counter_mark[10] + 1,
          "GRP_BROKEN read counts the timeout from its commit in E + 11");
    set_timeout(2);
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x801);
    next(4);
    g[1] = leg(1, 2, 0, 3, 5, 100, 1, 0x801);
    a = now;
    next(8);
    expect_pair(g, a, 0, "tlast in the expiry cycle takes precedence");
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x802);
    a0 = now;
    next(10);
    expect_leg(0, &g[0], a0 + 4, 0, 21, "LEG_TIMEOUT 2 acts as 4");

    set_timeout(10);
    g[0] = leg(0, 3, 0, 3, 5, 100, 1, 0x803);
    next(8);
    g[1] = leg(1, 3, 0, 3, 5, 100, 1, 0x803);
    a0 = now;
    next(11);
    expect_leg(0, &g[0], a0 + 10, 0, 21, "count restarts at each held leg");
    expect_leg(0, &g[1], a0 + 10, 1, 21, "second held leg of the timeout");

    /* A late leg just after the expiry arrives in E + 8 */
    now = a0 + 11;
    check(mrg_model_order_hold(0, now) == a0 + 18, "tlast after a two-leg timeout paced to E + 8");
    now = a0 + 18;
    g[2] = leg(2, 3, 0, 3, 5, 100, 1, 0x803);
    next(4);
    expect_leg(0, &g[2], a0 + 18, 0, 21, "late leg after the timeout");

    set_timeout(100);
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x804);
    a0 = now;
    mrg_model_write(a0 + 30, 0x0028, 20);
    next(40);
    expect_leg(0, &g[0], a0 + 33, 0, 21, "new threshold from W + 3, count kept");
    set_timeout(0x400);
    check(delta(11) == 4 && delta(10) == 5 && delta(8) == 1, "timeout counters");

    /* Pacing after a rejected group: a runt transferred in A + 5 waits for A + 8 */
    /* Interface specification, Streams, and Design review, finding 20 */
    printf("groups: pacing after groups\n");
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x900);
    next(4);
    g[1] = leg(1, 2, 0, 3, 5, 152, 1, 0x900);
    a = now;
    now = a + 5;
    check(mrg_model_order_hold(0, now) == a + 8, "runt held to A + 8");
    now = a + 8;
    s = send_on(0, single_beat0(1, 0, 3, 5), 0, 0, 0, 1, 1, 0, 0);
    next(4);
    expect_pair(g, a, 11, "rejected group");
    expect_leg(0, &s, a + 8, 0, 1, "runt leaves after the group's last outcome");

    /* Reset discards held legs */
    /* Interface specification, Reset */
    printf("groups: reset\n");
    g[0] = leg(0, 2, 0, 3, 5, 100, 1, 0x901);
    next(4);
    mrg_model_init(0);
    next(2000);
    check(mrg_model_pending() == 0 && !mrg_model_group_open(now) && mrg_model_leg_free(now) == 1024 &&
              mrg_model_counter(8) == 0,
          "held legs get no outcome");
}

/* Reservations of every open group, by side */
static void group_reservations(int account, i128 *buy, i128 *sell, int *open)
{
    *buy = *sell = 0;
    *open = 0;
    for (size_t i = 0; i < (size_t)16 * model.cfg.sets; i++) {
        const entry_t *e = &model.table[i];
        if (!e->used || !e->group || e->account != account)
            continue;
        const leg_record_t *g = &model.legs[e->record];
        (*open)++;
        for (int j = 0; j < g->n; j++)
            if (!g->done[j])
                *(g->sell[j] ? sell : buy) += (i128)g->qty[j] * g->unit[j];
    }
}

/* Interface specification, Exposure: the open buy and sell are the sums of Rb and Rs over open groups */
static void test_groups_random(void)
{
    printf("groups: random fills against the reservation sums\n");
    mrg_model_init(0);
    now = 100;
    set_class(0, 4, 0x300, 0, 50);
    set_instrument(5, 0x01, 1, 1000, 1000000);
    set_instrument(6, 0x01, 3, 1000, 1000000);
    set_account(12, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0, 0);
    md(0x31, 5, 100, 100);
    md(0x31, 6, 100, 100);
    next(40);

    uint64_t x = 0x2545F4914F6CDD1DULL;
    int sums_ok = 1, free_ok = 1, groups = 0;
    for (int step = 0; step < 3000; step++) {
        x ^= x << 13;
        x ^= x >> 7;
        x ^= x << 17;
        uint64_t id = 0xE000 + x % 24;
        if (x % 5 == 0) {
            int n = 2 + (int)((x >> 8) % 3);
            for (int i = 0; i < n; i++) {
                uint64_t r = x >> (12 + 8 * i);
                send_on(0, leg_beat0(i, n, (int)(r & 1), 0, 12, 5 + (int)((r >> 1) & 1)), 60 + (uint32_t)((r >> 2) % 80),
                        1 + (uint32_t)((r >> 3) % 200), id, 4, 1, 0, 0);
                next(4);
            }
            groups++;
        } else {
            static const int types[8] = {0x20, 0x21, 0x21, 0x21, 0x22, 0x22, 0x23, 0x25};
            int type = types[(x >> 8) & 7];
            report_leg(type, 1 + (int)((x >> 11) % 2), (int)((x >> 13) % 5), 90 + (uint32_t)((x >> 16) % 20),
                       1 + (uint32_t)((x >> 24) % 150), id);
        }
        next(12);
        i128 buy, sell;
        int open;
        group_reservations(12, &buy, &sell, &open);
        sums_ok &= model.exposure_now[12].open_buy == buy && model.exposure_now[12].open_sell == sell;
        free_ok &= mrg_model_leg_free(now + 10) == 1024 - open;
    }
    for (int i = 0; i < 24; i++)
        report_leg(0x23, 0, 0, 0, 0, 0xE000 + (uint64_t)i);
    next(40);
    while (mrg_model_pending()) {
        svBitVecVal w[8];
        long long c;
        for (int stream = 0; stream < 2; stream++)
            while (mrg_model_expect(0, stream, w, &c))
                ;
    }
    check(groups > 400 && sums_ok, "open buy and sell equal the sums of Rb and Rs after every report");
    check(free_ok, "LEG_FREE equals the records of closed groups");
    check(model.exposure_now[12].open_buy == 0 && model.exposure_now[12].open_sell == 0 &&
              mrg_model_leg_free(now) == 1024,
          "every group closed releases everything");
}

static void test_groups_large(void)
{
    sent_t g[4][4], s;
    long long a;

    /* Interface specification, Serial order and commit */
    printf("groups: large build\n");
    mrg_model_init(1);
    now = 100;
    set_class(0, 4, 0x100, 0, 50);
    set_instrument(5, 0x01, 1, 1000, 1000000);
    set_account(3, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0x7FFFFFFFFFFFFFFFULL, 0, 0);
    md(0x31, 5, 100, 100);
    next(40);
    mark_counters();

    /* Cancel on lane 1 that commits before the group on lane 0 */
    g[0][0] = leg(0, 2, 0, 3, 5, 100, 1, 0xB00);
    now += 3;
    s = send_on(1, single_beat0(2, 0, 3, 5), 0, 0, 0xB00, 4, 1, 0, 0);
    a = now;
    now += 1;
    g[0][1] = leg(1, 2, 0, 3, 5, 100, 1, 0xB00);
    next(8);
    expect_leg(1, &s, a, 0, 7, "cancel before the group's commit");
    expect_leg(0, &g[0][0], a + 1, 0, 0, "group after the cancel");
    expect_leg(0, &g[0][1], a + 1, 1, 0, "group after the cancel");

    /* One ID on two lanes in one cycle */
    for (int i = 0; i < 2; i++) {
        for (int lane = 0; lane < 2; lane++)
            g[lane][i] = send_on(lane, leg_beat0(i, 2, 0, 0, 3, 5), 100, 1, 0xB01, 4, 1, 0, 0);
        a = now;
        next(4);
    }
    for (int i = 0; i < 2; i++) {
        expect_leg(0, &g[0][i], a, i, 0, "first lane wins the ID");
        expect_leg(1, &g[1][i], a, i, 6, "second lane DUPLICATE");
    }

    /* Two lanes time out in one cycle */
    set_timeout(8);
    for (int lane = 0; lane < 2; lane++)
        g[lane][0] = send_on(lane, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0xB10 + (uint64_t)lane, 4, 1, 0, 0);
    a = now;
    next(12);
    for (int lane = 0; lane < 2; lane++)
        expect_leg(lane, &g[lane][0], a + 8, 0, 21, "timeouts on two lanes at once");
    set_timeout(0x400);

    /* Take all but four leg records */
    /* Interface specification, Open-order table and Visibility, and Design review, finding 24 */
    printf("groups: free list\n");
    int fill_ok = 1;
    uint64_t id = 0x1000000;
    for (int k = 0; k < 8186 / 4 + 1; k++) {
        for (int i = 0; i < 2; i++) {
            for (int lane = 0; lane < 4 && k * 4 + lane < 8186; lane++)
                send_on(lane, leg_beat0(i, 2, 0, 0, 3, 5), 100, 1, id + (uint64_t)(k * 4 + lane), 4, 1, 0, 0);
            next(4);
        }
        for (int lane = 0; lane < 4; lane++) {
            svBitVecVal w[8];
            long long c;
            while (mrg_model_expect(lane, 0, w, &c))
                ;
            fill_ok &= !mrg_model_expect(lane, 1, w, &c);
        }
    }
    next(20);
    for (int lane = 0; lane < 4; lane++) {
        svBitVecVal w[8];
        long long c;
        while (mrg_model_expect(lane, 0, w, &c))
            ;
        fill_ok &= !mrg_model_expect(lane, 1, w, &c);
    }
    check(fill_ok && mrg_model_counter(8) - counter_mark[8] == 8186 + 2, "8186 groups accepted after two");
    check(mrg_model_leg_free(now) == 4, "four records left");

    /* Four groups commit in consecutive cycles and take the last four */
    for (int i = 0; i < 2; i++) {
        for (int lane = 0; lane < 4; lane++)
            g[lane][i] = send_on(lane, leg_beat0(i, 2, 0, 0, 3, 5), 100, 1, 0xC00 + (uint64_t)lane, 4, 1, 0, 0);
        a = now;
        next(4);
    }
    for (int lane = 0; lane < 4; lane++)
        for (int i = 0; i < 2; i++)
            expect_leg(lane, &g[lane][i], a, i, 0, "four groups in C to C + 3");
    check(mrg_model_leg_free(a + 11) == 4 && mrg_model_leg_free(a + 14) == 1 && mrg_model_leg_free(a + 15) == 0,
          "LEG_FREE falls once per commit");

    /* TABLE_FULL is below GROUP_FULL */
    uint64_t ids[17];
    same_slot_ids(0x0123456789ABCDEFULL, ids, 17);
    int free_ways = 0;
    for (int b = 0; b < 4; b++)
        for (int w = 0; w < 4; w++)
            free_ways += !table_slot(b, set_of(ids[0], b), w)->used;
    for (int i = 0; i < free_ways; i++) {
        s = send_on(0, single_beat0(1, 0, 3, 5), 100, 1, ids[i], 4, 1, 0, 0);
        a = now;
        next(4);
        expect_leg(0, &s, a, 0, 0, "fill the candidate slots");
    }
    for (int i = 0; i < 2; i++) {
        g[0][i] = send_on(0, leg_beat0(i, 2, 0, 0, 3, 5), 100, 1, ids[free_ways], 4, 1, 0, 0);
        a = now;
        next(4);
    }
    for (int i = 0; i < 2; i++)
        expect_leg(0, &g[0][i], a, i, 20, "TABLE_FULL below GROUP_FULL");
    for (int i = 0; i < 2; i++) {
        g[0][i] = send_on(0, leg_beat0(i, 2, 0, 0, 3, 5), 100, 1, 0xC10, 4, 1, 0, 0);
        a = now;
        next(4);
    }
    for (int i = 0; i < 2; i++)
        expect_leg(0, &g[0][i], a, i, 22, "GROUP_FULL");

    /* A record freed by a report merged in R is taken by a group committing in R + 12, not R + 11 */
    next(20);
    long long ar = now;
    report_full(0x23, 0, 0, 0, 0xC00, 4);
    long long r = ar + 2;
    now = ar - 2;
    g[0][0] = send_on(0, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0xC20, 4, 1, 0, 0);
    now = ar - 1;
    g[1][0] = send_on(1, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0xC21, 4, 1, 0, 0);
    now = ar + 2;
    g[0][1] = send_on(0, leg_beat0(1, 2, 0, 0, 3, 5), 100, 1, 0xC20, 4, 1, 0, 0);
    now = ar + 3;
    g[1][1] = send_on(1, leg_beat0(1, 2, 0, 0, 3, 5), 100, 1, 0xC21, 4, 1, 0, 0);
    next(4);
    for (int i = 0; i < 2; i++) {
        expect_leg(0, &g[0][i], ar + 2, i, 22, "group committing in R + 11");
        expect_leg(1, &g[1][i], ar + 3, i, 0, "group committing in R + 12");
    }
    check(mrg_model_leg_free(r + 11) == 0 && mrg_model_leg_free(r + 12) == 1 && mrg_model_leg_free(r + 13) == 0,
          "LEG_FREE around the freed record");
    check(delta(9) == 4 && delta(32 + 22) == 4 && delta(32 + 20) == 2, "group counters on the free list");

    /* The timeout counts only cycles with the lane's tready high */
    /* Interface specification, Timeout, and Design review, finding 22 */
    printf("groups: timeout with tready\n");
    report_full(0x23, 0, 0, 0, 0xC01, 4);
    next(20);
    set_timeout(8);
    a = now;
    for (int lane = 0; lane < 3; lane++)
        g[lane][0] = send_on(lane, leg_beat0(0, 2, 0, 0, 3, 5), 100, 1, 0xD00 + (uint64_t)lane, 4, 1, 0, 0);
    for (long long c = a; c < a + 60; c++) {
        int low0 = c >= a + 4 && c <= a + 10;
        int low2 = c >= a + 1 && c <= a + 30;
        if (c == a + 31) {
            now = c;
            g[2][1] = send_on(2, leg_beat0(1, 2, 0, 0, 3, 5), 100, 1, 0xD02, 4, 1, 0, 0);
        }
        mrg_model_order_ready(c, (low0 ? 0 : 1) | 2 | (low2 ? 0 : 4) | 8);
        mrg_model_advance(c);
        if (c == a + 15)
            check(mrg_model_order_hold(0, c + 1) == a + 19, "expiry in A + 15 paces to A + 19");
    }
    now = a + 60;
    expect_leg(0, &g[0][0], a + 15, 0, 21, "seven low cycles not counted");
    expect_leg(1, &g[1][0], a + 8, 0, 21, "always ready lane expires at A + 8");
    expect_leg(2, &g[2][0], a + 31, 0, 0, "group kept through 30 low cycles");
    expect_leg(2, &g[2][1], a + 31, 1, 0, "group kept through 30 low cycles");
}

/* Positions across venues */
#define MAX63 0x7FFFFFFFFFFFFFFFULL

static void set_listing(int index, int flags, int tick, uint32_t security)
{
    reg(0x0100, index);
    reg(0x0104, flags);
    reg(0x0108, tick);
    reg(0x010C, 100000);
    reg(0x0110, 0xFFFFFFFFu);
    reg(0x0114, 0x7FFFFFFFu);
    reg(0x011C, security);
    reg(0x0118, 1);
}

static void stage_security(int index, int enable, uint64_t max_long, uint64_t max_short)
{
    reg(0x0500, index);
    reg(0x0504, enable);
    reg(0x0508, (uint32_t)max_long);
    reg(0x050C, (uint32_t)(max_long >> 32));
    reg(0x0510, (uint32_t)max_short);
    reg(0x0514, (uint32_t)(max_short >> 32));
}

static void set_security(int index, int enable, uint64_t max_long, uint64_t max_short)
{
    stage_security(index, enable, max_long, max_short);
    reg(0x0518, 1);
}

/* Outside fill on report lane 0 at the current cycle */
static void outside_full(int sell, int account, int instrument, uint32_t price, uint32_t qty, int nbeats, int keep_ok)
{
    uint64_t beat[4] = {0x26 | ((uint64_t)sell << 8) | ((uint64_t)account << 32) | ((uint64_t)instrument << 48),
                        (uint64_t)price | ((uint64_t)qty << 32), 0x0BADC0DEULL, 0};
    svBitVecVal words[8];
    pack(words, beat);
    mrg_model_report(0, now, words, nbeats, keep_ok);
}

static void outside(int sell, int account, int instrument, uint32_t price, uint32_t qty)
{
    outside_full(sell, account, instrument, price, qty, 4, 1);
    next(4);
}

/* SEC_READ with W the current cycle, of the staged SEC_INDEX */
static void share_read(void)
{
    mrg_model_write(now, 0x051C, 0);
    next(1);
}

static int snapshot_is(long long position, long long open_buy, long long open_sell, const char *name)
{
    long long got[3] = {mrg_model_sec_snapshot(0), mrg_model_sec_snapshot(1), mrg_model_sec_snapshot(2)};
    int ok = got[0] == position && got[1] == open_buy && got[2] == open_sell;
    if (!ok)
        printf("  %s: snapshot %lld %lld %lld, expected %lld %lld %lld\n", name, got[0], got[1], got[2], position,
               open_buy, open_sell);
    check(ok, name);
    return ok;
}

static int shares_are(int security, long long position, long long open_buy, long long open_sell, const char *name)
{
    long long got[3] = {mrg_model_sec_position(security), mrg_model_sec_open_buy(security),
                        mrg_model_sec_open_sell(security)};
    int ok = got[0] == position && got[1] == open_buy && got[2] == open_sell;
    if (!ok)
        printf("  %s: security %d at %lld %lld %lld, expected %lld %lld %lld\n", name, security, got[0], got[1],
               got[2], position, open_buy, open_sell);
    check(ok, name);
    return ok;
}

/* Two legs on two instruments, four cycles apart */
static long long pair_on(sent_t *g, int sell0, int instrument0, uint32_t qty0, int sell1, int instrument1,
                         uint32_t qty1, uint64_t id)
{
    g[0] = leg(0, 2, sell0, 3, instrument0, 100, qty0, id);
    next(4);
    g[1] = leg(1, 2, sell1, 3, instrument1, 100, qty1, id);
    long long a = now;
    next(4);
    return a;
}

/* Small build with one class, account 3 without limits and a band of 50 to 150 on every listing used */
static void positions_setup(int build)
{
    mrg_model_init(build);
    now = 100;
    set_class(0, 4, 0x300, 0, 50);
    set_account(3, MAX63, MAX63, MAX63, MAX63, 0, 0);
    set_account(5, MAX63, MAX63, 50, 50, 0, 0);
}

static void quote_all(int first, int last)
{
    for (int i = first; i <= last; i++) {
        md(0x31, i, 100, 100);
        next(1);
    }
    next(40);
}

/* Interface specification, Share check and Securities */
static void test_share_limits(void)
{
    sent_t s, g[2];
    long long a, w;

    printf("positions: setup\n");
    positions_setup(0);
    check(mrg_model_sec_open_buy(0) == 0 && mrg_model_sec_position(511) == 0 && mrg_model_sec_snapshot(1) == 0 &&
              mrg_model_sec_open_buy(512) == 0,
          "shares zero after reset");
    set_listing(20, 0x01, 1, 7);
    set_listing(21, 0x01, 1, 512 + 7);
    set_listing(22, 0x01, 1, 8);
    set_listing(23, 0x01, 1, 9);
    set_listing(24, 0x01, 1, 9);
    set_listing(43, 0x01, 1, 27);
    set_listing(45, 0x01, 1, 0);
    set_security(7, 1, 1000, 1000);
    set_security(9, 1, 100, 100);
    set_security(27, 1, 1000, 0);
    quote_all(20, 45);
    mark_counters();

    /* Two listings of one security, the second named modulo the count */
    printf("positions: one security on two instruments\n");
    s = order(1, 0, 3, 20, 100, 600, 0x7000);
    expect_reason(&s, 0, "buy 600 on the first listing");
    s = order(1, 0, 3, 21, 100, 400, 0x7001);
    expect_reason(&s, 0, "buy 400 on the second listing reaches the maximum long");
    s = order(1, 0, 3, 20, 100, 1, 0x7002);
    expect_reason(&s, 24, "one more share fails POSITION_LONG");
    s = order(1, 1, 3, 21, 100, 1000, 0x7003);
    expect_reason(&s, 0, "sell 1000 reaches the maximum short");
    s = order(1, 1, 3, 20, 100, 1, 0x7004);
    expect_reason(&s, 25, "one more share fails POSITION_SHORT");
    shares_are(7, 0, 1000, 1000, "open buy and sell summed over both listings");

    /* Lower codes win over 24 and 25 */
    s = order(1, 0, 5, 20, 100, 1, 0x7005);
    expect_reason(&s, 18, "LONG before POSITION_LONG");
    s = order(1, 1, 5, 21, 100, 1, 0x7006);
    expect_reason(&s, 19, "SHORT before POSITION_SHORT");
    s = order(1, 0, 3, 20, 100, 1, 0x7000);
    expect_reason(&s, 6, "DUPLICATE before POSITION_LONG");
    check(delta(56) == 1 && delta(57) == 1, "REJECT_24 and REJECT_25 count");

    /* A disabled security keeps its totals */
    printf("positions: disabled security\n");
    s = order(1, 0, 3, 22, 100, 5000, 0x7010);
    expect_reason(&s, 0, "buy 5000 on a disabled security");
    shares_are(8, 0, 5000, 0, "disabled security reserves");
    report(0x22, 0, 100, 5000, 0x7010);
    next(12);
    shares_are(8, 5000, 0, 0, "disabled security fill moves the position");
    set_security(8, 1, 5000, 0);
    next(4);
    s = order(1, 0, 3, 22, 100, 1, 0x7011);
    expect_reason(&s, 24, "enabled later, the position counts");
    s = order(1, 1, 3, 22, 100, 1, 0x7012);
    expect_reason(&s, 0, "a sell within the long position passes a zero maximum short");
    shares_are(8, 5000, 0, 1, "sell reserved");

    /* Limits commit in W, seen from A = W + 3 */
    printf("positions: limits seen from W + 3\n");
    stage_security(27, 1, 0, 0);
    w = now;
    mrg_model_write(w, 0x0518, 1);
    now = w + 2;
    s = order(1, 0, 3, 43, 100, 1, 0x7020);
    expect_reason(&s, 0, "A = W + 2 reads the old maximum long");
    stage_security(27, 1, 1000, 0);
    w = now;
    mrg_model_write(w, 0x0518, 1);
    now = w + 2;
    s = order(1, 0, 3, 43, 100, 1, 0x7021);
    expect_reason(&s, 24, "A = W + 2 reads the old zero");
    stage_security(27, 1, 0, 0);
    w = now;
    mrg_model_write(w, 0x0518, 1);
    now = w + 3;
    s = order(1, 0, 3, 43, 100, 1, 0x7022);
    expect_reason(&s, 24, "A = W + 3 reads the new zero");
    stage_security(27, 1, 1000, 0);
    w = now;
    mrg_model_write(w, 0x0518, 1);
    now = w + 3;
    s = order(1, 0, 3, 43, 100, 1, 0x7023);
    expect_reason(&s, 0, "A = W + 3 reads the new maximum");

    /* An index at or above the count commits nothing */
    set_security(512, 1, 0, 0);
    next(4);
    s = order(1, 0, 3, 45, 100, 1, 0x7024);
    expect_reason(&s, 0, "SEC_INDEX 512 leaves security 0 disabled");

    /* Group legs on one security, each side on its own total */
    printf("positions: group with a buy and a sell on one security\n");
    mark_counters();
    a = pair_on(g, 0, 23, 60, 0, 24, 41, 0x7030);
    expect_pair(g, a, 24, "two buys summed to 101 over 100");
    a = pair_on(g, 0, 23, 60, 1, 24, 100, 0x7031);
    expect_pair(g, a, 0, "buy 60 and sell 100 each within its side");
    shares_are(9, 0, 60, 100, "group reserves on both sides of one security");
    a = pair_on(g, 0, 24, 40, 1, 23, 1, 0x7032);
    expect_pair(g, a, 25, "the sell leg alone fails");
    a = pair_on(g, 1, 23, 1, 0, 24, 41, 0x7033);
    expect_pair(g, a, 24, "both fail, POSITION_LONG wins");
    a = pair_on(g, 0, 23, 20, 0, 24, 20, 0x7034);
    expect_pair(g, a, 0, "two buys summed to the maximum");
    shares_are(9, 0, 100, 100, "second group reserved");
    check(delta(56) == 4 && delta(57) == 2 && delta(9) == 3, "group rejects counted per leg");

    /* Each leg reads the limits in force at its own arrival */
    set_security(9, 1, 1000, 100);
    next(4);
    s = order(1, 0, 3, 45, 100, 1, 0x7037);
    expect_reason(&s, 0, "order between the limit commits");
    stage_security(9, 1, 105, 100);
    g[0] = leg(0, 2, 0, 3, 23, 100, 3, 0x7035);
    next(1);
    mrg_model_write(now, 0x0518, 1);
    next(3);
    g[1] = leg(1, 2, 0, 3, 24, 100, 3, 0x7035);
    a = now;
    next(4);
    expect_pair(g, a, 24, "leg 1 checked against the lower limit it read");
    stage_security(9, 1, 1000, 100);
    g[0] = leg(0, 2, 0, 3, 23, 100, 3, 0x7036);
    next(1);
    mrg_model_write(now, 0x0518, 1);
    next(3);
    g[1] = leg(1, 2, 0, 3, 24, 100, 3, 0x7036);
    a = now;
    next(4);
    expect_pair(g, a, 24, "leg 0 checked against the lower limit it read");
    a = pair_on(g, 0, 24, 3, 0, 23, 3, 0x7038);
    expect_pair(g, a, 0, "both legs read the higher limit");
}

/* Interface specification, Share reservation and Report releases and positions */
static void test_share_groups(void)
{
    sent_t g[4];
    long long a;

    printf("positions: four legs on four securities\n");
    positions_setup(0);
    for (int i = 0; i < 4; i++)
        set_listing(25 + i, 0x01, 1, 10 + i);
    for (int i = 0; i < 4; i++)
        set_security(10 + i, 1, 1000, 1000);
    quote_all(25, 28);
    mark_counters();

    static const int sides[4] = {0, 1, 0, 1};
    static const uint32_t qty[4] = {10, 20, 30, 40};
    for (int i = 0; i < 4; i++) {
        g[i] = leg(i, 4, sides[i], 3, 25 + i, 100, qty[i], 0x7100);
        a = now;
        next(4);
    }
    for (int i = 0; i < 4; i++)
        expect_leg(0, &g[i], a, i, 0, "four-leg group accepted");
    shares_are(10, 0, 10, 0, "leg 0 reserved");
    shares_are(11, 0, 0, 20, "leg 1 reserved");
    shares_are(12, 0, 30, 0, "leg 2 reserved");
    shares_are(13, 0, 0, 40, "leg 3 reserved");

    report_leg(0x20, 0, 0, 0, 0, 0x7100);
    for (int i = 0; i < 4; i++)
        report_leg(0x21, 0, i, 100, 4 + i, 0x7100);
    next(12);
    shares_are(10, 4, 6, 0, "partial fill of leg 0");
    shares_are(11, -5, 0, 15, "partial fill of leg 1");
    shares_are(12, 6, 24, 0, "partial fill of leg 2");
    shares_are(13, -7, 0, 33, "partial fill of leg 3");

    report_leg(0x23, 0, 0, 0, 0, 0x7100);
    next(12);
    shares_are(10, 4, 0, 0, "cancel releases leg 0");
    shares_are(11, -5, 0, 0, "cancel releases leg 1");
    shares_are(12, 6, 0, 0, "cancel releases leg 2");
    shares_are(13, -7, 0, 0, "cancel releases leg 3");
    check(!mrg_model_is_open(0x7100) && delta(2) == 6, "group closed after six reports");

    /* An overfill releases what the leg held and moves the position by the whole fill */
    for (int i = 0; i < 4; i++) {
        g[i] = leg(i, 4, sides[i], 3, 25 + i, 100, qty[i], 0x7101);
        a = now;
        next(4);
    }
    for (int i = 0; i < 4; i++)
        expect_leg(0, &g[i], a, i, 0, "second four-leg group accepted");
    report_leg(0x21, 0, 2, 100, 50, 0x7101);
    report_leg(0x22, 0, 1, 100, 5, 0x7101);
    next(12);
    shares_are(12, 56, 0, 0, "overfill of leg 2");
    shares_are(11, -10, 0, 0, "short full fill of leg 1 releases all of it");
    report_leg(0x22, 0, 0, 100, 10, 0x7101);
    report_leg(0x22, 0, 3, 100, 40, 0x7101);
    report_leg(0x22, 0, 2, 100, 1, 0x7101);
    next(12);
    shares_are(10, 14, 0, 0, "full fill of leg 0");
    shares_are(13, -47, 0, 0, "full fill of leg 3");
    check(!mrg_model_is_open(0x7101) && mrg_model_sec_position(12) == 57, "last leg closes the group");
}

/* Interface specification, Share check (replace), Reject reasons (MISMATCH) and Report releases */
static void test_share_replace(void)
{
    sent_t s, g[2];
    long long a;

    printf("positions: replace rules\n");
    positions_setup(0);
    set_listing(29, 0x01, 1, 14);
    set_listing(31, 0x01, 1, 16);
    set_listing(32, 0x01, 1, 17);
    set_listing(44, 0x01, 1, 28);
    set_security(14, 1, 1000, 1000);
    quote_all(29, 44);

    s = order(1, 0, 3, 29, 100, 800, 0x7200);
    expect_reason(&s, 0, "buy 800");
    next(8);
    s = order(3, 0, 3, 29, 100, 1001, 0x7200);
    expect_reason(&s, 24, "replace adding 201 over the maximum");
    s = order(3, 0, 3, 29, 100, 1000, 0x7200);
    expect_reason(&s, 0, "replace adding 200 to the maximum");
    shares_are(14, 0, 1000, 0, "replace reserves Qp - Ql");
    report(0x24, 0, 0, 0, 0x7200);
    next(12);
    shares_are(14, 0, 1000, 0, "replaced report releases nothing");
    set_security(14, 1, 0, 1000);
    next(4);
    s = order(3, 0, 3, 29, 100, 300, 0x7200);
    expect_reason(&s, 0, "replace down passes a zero maximum");
    shares_are(14, 0, 1000, 0, "replace down reserves nothing");
    report(0x24, 0, 0, 0, 0x7200);
    next(12);
    shares_are(14, 0, 300, 0, "replaced report releases 700");

    s = order(1, 1, 3, 29, 100, 500, 0x7201);
    expect_reason(&s, 0, "sell 500");
    next(8);
    s = order(3, 1, 3, 29, 100, 1200, 0x7201);
    expect_reason(&s, 25, "sell replace adding 700 over the maximum short");
    s = order(3, 1, 3, 29, 100, 1000, 0x7201);
    expect_reason(&s, 0, "sell replace to the maximum short");
    report(0x25, 3, 0, 0, 0x7201);
    next(12);
    shares_are(14, 0, 300, 500, "rejected replace releases its addition");

    /* Buy 100, replace to 500, fill 200 before the replaced report */
    printf("positions: fills racing a replace\n");
    s = order(1, 0, 3, 31, 100, 100, 0x7210);
    expect_reason(&s, 0, "buy 100");
    next(8);
    s = order(3, 0, 3, 31, 100, 500, 0x7210);
    expect_reason(&s, 0, "replace to 500");
    shares_are(16, 0, 500, 0, "500 reserved");
    report(0x21, 0, 100, 200, 0x7210);
    next(12);
    shares_are(16, 200, 300, 0, "fill of 200 releases 200");
    report(0x24, 0, 0, 0, 0x7210);
    next(12);
    shares_are(16, 200, 300, 0, "replaced report releases nothing");
    report(0x22, 0, 100, 300, 0x7210);
    next(12);
    shares_are(16, 500, 0, 0, "full fill releases the rest");

    /* Buy 100, replace to 50, fill 30, full fill 20 */
    s = order(1, 0, 3, 31, 100, 100, 0x7211);
    expect_reason(&s, 0, "buy 100");
    next(8);
    s = order(3, 0, 3, 31, 100, 50, 0x7211);
    expect_reason(&s, 0, "replace to 50");
    shares_are(16, 500, 100, 0, "replace down adds nothing");
    report(0x21, 0, 100, 30, 0x7211);
    next(12);
    shares_are(16, 530, 70, 0, "fill of 30 releases 30");
    report(0x22, 0, 100, 20, 0x7211);
    next(12);
    shares_are(16, 550, 0, 0, "full fill with the replace pending releases everything");
    check(!mrg_model_is_open(0x7211), "order closed");

    /* Remap with an order open */
    printf("positions: replace after a remap\n");
    s = order(1, 0, 3, 32, 100, 100, 0x7220);
    expect_reason(&s, 0, "buy 100 on security 17");
    set_listing(32, 0x01, 1, 18);
    next(4);
    s = order(3, 0, 3, 32, 100, 150, 0x7220);
    expect_reason(&s, 8, "replace after the remap fails MISMATCH");
    s = order(3, 0, 3, 32, 100, 50, 0x7220);
    expect_reason(&s, 8, "replace down after the remap fails MISMATCH");
    s = order(1, 0, 3, 32, 100, 10, 0x7221);
    expect_reason(&s, 0, "new order on the remapped listing");
    shares_are(17, 0, 100, 0, "open order stays on security 17");
    shares_are(18, 0, 10, 0, "new order on security 18");
    report(0x21, 0, 100, 40, 0x7220);
    next(12);
    shares_are(17, 40, 60, 0, "fill on the recorded security");
    s = order(2, 0, 3, 32, 0, 0, 0x7220);
    expect_reason(&s, 0, "cancel after the remap");
    report(0x23, 0, 0, 0, 0x7220);
    next(12);
    shares_are(17, 40, 0, 0, "cancelled report releases on the recorded security");
    shares_are(18, 0, 10, 0, "security 18 untouched");

    /* A replace of a group gets no share check */
    printf("positions: replace of a group\n");
    a = pair_on(g, 0, 44, 10, 0, 44, 10, 0x7230);
    expect_pair(g, a, 0, "group on a disabled security");
    set_security(28, 1, 0, 0);
    next(4);
    s = order(3, 0, 3, 44, 100, 100, 0x7230);
    expect_reason(&s, 23, "GROUP_REPLACE, not POSITION_LONG");
    set_listing(44, 0x01, 1, 29);
    next(4);
    s = order(3, 0, 3, 44, 100, 100, 0x7230);
    expect_reason(&s, 23, "GROUP_REPLACE after a remap, not MISMATCH");
    shares_are(28, 0, 20, 0, "group still reserves on its recorded security");
}

/* Interface specification, Outside fills and Execution report input */
static void test_outside_fills(void)
{
    long long w;

    printf("positions: outside fills\n");
    positions_setup(0);
    set_listing(20, 0x01, 2, 7);
    set_listing(33, 0x00, 1, 7);
    set_listing(40, 0x01, 0xFFFF, 25);
    set_instrument(34, 0x01, 1, 100000, 1000000);
    quote_all(20, 20);
    mark_counters();

    outside(0, 3, 20, 100, 10);
    next(12);
    shares_are(7, 10, 0, 0, "outside buy moves the security position");
    check(mrg_model_position(3) == 2000, "outside buy moves the account position by q * p * t");
    outside(1, 3, 20, 50, 4);
    next(12);
    shares_are(7, 6, 0, 0, "outside sell");
    check(mrg_model_position(3) == 1600, "account position after the sell");
    outside(0, 3, 33, 100, 10);
    outside(0, 3, 35, 100, 10);
    next(12);
    shares_are(7, 6, 0, 0, "not valid instruments move nothing");
    check(delta(12) == 2 && delta(13) == 2, "OUT_APPLIED and OUT_DROPPED");

    /* Malformed only for what the message shows */
    outside(0, 3, 20, 0, 10);
    outside(0, 3, 20, 100, 0);
    outside(0, 64, 20, 100, 10);
    outside(0, 3, 2048, 100, 10);
    outside_full(0, 3, 20, 100, 10, 3, 1);
    next(4);
    outside_full(0, 3, 20, 100, 10, 4, 0);
    next(4);
    outside(0, 63, 2047, 100, 10);
    next(12);
    check(delta(3) == 6 && delta(12) == 2 && delta(13) == 3, "malformed outside fills");
    check(delta(2) == 0 && delta(4) == 0 && delta(5) == 0, "outside fills are not reports of an order");

    /* The report copy sees an instrument commit from R = W + 3 */
    reg(0x0100, 41);
    reg(0x0104, 0x01);
    reg(0x011C, 26);
    w = now;
    mrg_model_write(w, 0x0118, 1);
    outside_full(0, 3, 41, 100, 10, 4, 1);
    next(1);
    outside_full(0, 3, 41, 100, 7, 4, 1);
    next(20);
    shares_are(26, 7, 0, 0, "R = W + 2 dropped, R = W + 3 applied");
    check(delta(12) == 3 && delta(13) == 4, "report copy boundary counted");
    check(mrg_model_counter_at(12, w + 12) == 2 && mrg_model_counter_at(12, w + 13) == 3,
          "OUT_APPLIED counted at R + 9");

    /* Saturation of both positions */
    printf("positions: saturation\n");
    outside(0, 6, 40, 0xFFFFFFFFu, 0xFFFFFFFFu);
    next(12);
    check(mrg_model_position(6) == (long long)MAX63, "account position saturates");
    shares_are(25, 0xFFFFFFFFLL, 0, 0, "security position after a large fill");
    outside(1, 6, 40, 1, 1);
    next(12);
    check(mrg_model_position(6) == (long long)MAX63 - 0xFFFF, "account position leaves saturation");

    /* Reaching 2^63 in shares takes 2^31 fills, so start near the edge */
    model.shares_now[25].position = model.shares_seen[25].position = (i128)MAX63 - 10;
    model.shares_now[24].position = model.shares_seen[24].position = -(i128)MAX63 + 10;
    set_listing(39, 0x01, 1, 24);
    outside(0, 6, 40, 1, 100);
    outside(1, 6, 39, 1, 100);
    next(12);
    shares_are(25, (long long)MAX63, 0, 0, "security position saturates up");
    shares_are(24, -(long long)MAX63, 0, 0, "security position saturates down");
    reg(0x0500, 25);
    next(20);
    share_read();
    next(20);
    outside(1, 6, 40, 1, 5);
    next(30);
    snapshot_is((long long)MAX63, 0, 0, "snapshot between the saturated fill and the next");
    share_read();
    next(20);
    snapshot_is((long long)MAX63 - 5, 0, 0, "snapshot after the sell from saturation");
}

/* Interface specification, Share check and Visibility */
static void test_share_visibility(void)
{
    sent_t s;
    long long ar;

    printf("positions: R + 15 and R + 16\n");
    positions_setup(0);
    set_listing(35, 0x01, 1, 19);
    set_listing(38, 0x01, 1, 22);
    set_security(19, 1, 100, 100);
    set_security(22, 1, 100, 100);
    quote_all(35, 38);

    /* Cancelled report merged in R, order issued in R + 15 */
    s = order(1, 0, 3, 35, 100, 100, 0x7300);
    expect_reason(&s, 0, "buy 100 to the maximum");
    next(12);
    ar = now;
    report(0x23, 0, 0, 0, 0x7300);
    now = ar + 15;
    s = order(1, 0, 3, 35, 100, 1, 0x7301);
    expect_reason(&s, 24, "release not seen at I = R + 15");

    /* And in R + 16 */
    next(20);
    s = order(1, 0, 3, 35, 100, 100, 0x7302);
    expect_reason(&s, 0, "buy 100 again");
    next(12);
    ar = now;
    report(0x23, 0, 0, 0, 0x7302);
    now = ar + 16;
    s = order(1, 0, 3, 35, 100, 1, 0x7303);
    expect_reason(&s, 0, "release seen at I = R + 16");

    /* Outside fills on both sides of the boundary */
    next(20);
    ar = now;
    outside(0, 3, 38, 100, 100);
    now = ar + 15;
    s = order(1, 0, 3, 38, 100, 1, 0x7304);
    expect_reason(&s, 0, "outside buy not seen at I = R + 15");
    next(20);
    ar = now;
    outside(1, 3, 38, 100, 100);
    now = ar + 16;
    s = order(1, 0, 3, 38, 100, 1, 0x7305);
    expect_reason(&s, 0, "outside sell seen at I = R + 16");
    next(20);
    s = order(1, 0, 3, 38, 100, 99, 0x7306);
    expect_reason(&s, 24, "position 0 and open buy 2 leave 98");
    shares_are(22, 0, 2, 0, "security 22 after both outside fills");
}

/* Interface specification, Share read */
static void test_share_read(void)
{
    sent_t s[6];
    long long a, ar;

    printf("positions: share read\n");
    positions_setup(0);
    set_listing(36, 0x01, 1, 20);
    quote_all(36, 36);
    reg(0x0500, 20);
    next(20);

    /* Order commit in C = W - 3, not counted */
    a = now;
    s[0] = order(1, 0, 3, 36, 100, 10, 0x7400);
    next(a + 11 + 3 - now);
    share_read();
    next(20);
    snapshot_is(0, 0, 0, "commit in W - 3 not counted");
    share_read();
    next(20);
    snapshot_is(0, 10, 0, "commit counted later");

    /* Order commit in C = W - 4, counted */
    a = now;
    s[1] = order(1, 1, 3, 36, 100, 7, 0x7401);
    next(a + 11 + 4 - now);
    share_read();
    next(20);
    snapshot_is(0, 10, 7, "commit in W - 4 counted");

    /* Report in R = W - 20 and commit in C = W - 3, neither counted, both already applied */
    ar = now;
    report(0x22, 0, 100, 10, 0x7400);
    next(ar + 8 - now);
    s[2] = order(1, 0, 3, 36, 100, 5, 0x7402);
    next(ar + 2 + 20 - now);
    share_read();
    next(20);
    snapshot_is(0, 10, 7, "report in W - 20 not counted");

    /* Report in R = W - 21 and commit in C = W - 4, both counted */
    ar = now;
    report(0x21, 0, 100, 3, 0x7401);
    next(ar + 8 - now);
    s[3] = order(1, 0, 3, 36, 100, 2, 0x7403);
    next(ar + 2 + 21 - now);
    share_read();
    next(20);
    snapshot_is(7, 7, 4, "report in W - 21 counted");
    shares_are(20, 7, 7, 4, "quiescent totals");
    for (int i = 0; i < 4; i++)
        expect_reason(&s[i], 0, "share read orders accepted");

    /* An index out of range loads zero */
    reg(0x0500, 512);
    share_read();
    next(20);
    snapshot_is(0, 0, 0, "SEC_INDEX 512 reads zero");
    reg(0x0500, 20);
    share_read();
    next(20);
    snapshot_is(7, 7, 4, "SEC_INDEX 20 again");

    mrg_model_init(0);
    check(mrg_model_sec_snapshot(0) == 0 && mrg_model_sec_snapshot(1) == 0 && mrg_model_sec_snapshot(2) == 0 &&
              mrg_model_sec_position(20) == 0 && mrg_model_sec_open_buy(20) == 0,
          "reset clears the shares and the snapshot");

    /* After reset every listing names security 0 and no security is enabled */
    now = 100;
    set_class(0, 4, 0x300, 0, 50);
    set_account(3, MAX63, MAX63, MAX63, MAX63, 0, 0);
    set_instrument(36, 0x01, 1, 100000, 100000000);
    quote_all(36, 36);
    s[0] = order(1, 0, 3, 36, 100, 50000, 0x7410);
    expect_reason(&s[0], 0, "no limit after reset");
    shares_are(0, 0, 50000, 0, "listing on security 0 after reset");
}

/* Share reservations of every open order and group on a security, by side */
static void share_sums(int security, i128 *buy, i128 *sell)
{
    *buy = *sell = 0;
    for (size_t i = 0; i < (size_t)16 * model.cfg.sets; i++) {
        const entry_t *e = &model.table[i];
        if (!e->used)
            continue;
        if (!e->group) {
            if (e->security == security)
                *(e->sell ? sell : buy) += share_reservation(e);
            continue;
        }
        const leg_record_t *g = &model.legs[e->record];
        for (int j = 0; j < g->n; j++)
            if (!g->done[j] && g->security[j] == security)
                *(g->sell[j] ? sell : buy) += g->qty[j];
    }
}

/* Interface specification, Share reservation: the open buy and sell are the sums over open orders */
static void test_shares_random(void)
{
    printf("positions: random traffic against the reservation sums\n");
    positions_setup(0);
    set_listing(46, 0x01, 1, 30);
    set_listing(47, 0x01, 1, 31);
    set_listing(48, 0x01, 1, 30);
    set_security(30, 1, 4000, 4000);
    quote_all(46, 48);

    uint64_t x = 0x9E3779B97F4A7C15ULL;
    int sums_ok = 1, seen_ok = 1, accepts = 0;
    for (int step = 0; step < 4000; step++) {
        x ^= x << 13;
        x ^= x >> 7;
        x ^= x << 17;
        uint64_t id = 0xF000 + x % 16;
        int instrument = 46 + (int)((x >> 5) % 3);
        int sell = (int)((x >> 7) & 1);
        uint32_t qty = 1 + (uint32_t)((x >> 20) % 300);
        switch ((x >> 8) % 10) {
        case 0:
        case 1:
            send_on(0, single_beat0(1, sell, 3, instrument), 100, qty, id, 4, 1, 0, 0);
            next(4);
            break;
        case 2:
            send_on(0, single_beat0(3, sell, 3, instrument), 100, qty, id, 4, 1, 0, 0);
            next(4);
            break;
        case 3:
            for (int i = 0; i < 3; i++) {
                uint64_t r = x >> (24 + 6 * i);
                send_on(0, leg_beat0(i, 3, (int)(r & 1), 0, 3, 46 + (int)((r >> 1) % 3)), 100,
                        1 + (uint32_t)((r >> 3) % 200), id, 4, 1, 0, 0);
                next(4);
            }
            break;
        case 4:
            outside(sell, 3, instrument, 100, qty);
            break;
        case 5:
            if ((x >> 40) % 8 == 0) {
                set_listing(47, 0x01, 1, 30 + (int)((x >> 44) & 1));
                break;
            }
            /* fall through */
        default: {
            static const int types[8] = {0x20, 0x21, 0x21, 0x22, 0x23, 0x24, 0x25, 0x21};
            int type = types[(x >> 12) & 7];
            report_leg(type, 1 + (int)((x >> 15) % 3), (int)((x >> 17) % 3), 100, qty / 2 + 1, id);
            break;
        }
        }
        next(12);
        for (int security = 30; security < 32; security++) {
            i128 buy, sell_sum;
            share_sums(security, &buy, &sell_sum);
            sums_ok &= model.shares_now[security].open_buy == buy && model.shares_now[security].open_sell == sell_sum;
        }
        while (mrg_model_pending()) {
            svBitVecVal w[8];
            long long c;
            for (int stream = 0; stream < 2; stream++)
                while (mrg_model_expect(0, stream, w, &c))
                    accepts += stream == 0;
        }
    }
    for (int i = 0; i < 16; i++)
        report_leg(0x23, 0, 0, 0, 0, 0xF000 + (uint64_t)i);
    next(40);
    send_on(0, single_beat0(1, 0, 3, 46), 100, 1, 0xF100, 4, 1, 0, 0);
    next(40);
    for (int security = 30; security < 32; security++) {
        seen_ok &= memcmp(&model.shares_now[security], &model.shares_seen[security], sizeof(exposure_t)) == 0;
        seen_ok &= model.shares_now[security].open_sell == 0;
    }
    check(accepts > 300 && sums_ok, "open buy and sell equal the reservation sums after every event");
    check(seen_ok && mrg_model_sec_open_buy(30) == 1, "every order closed releases everything");
}

/* Interface specification, Builds and Securities */
static void test_shares_large(void)
{
    sent_t s, g[4];
    long long a;

    printf("positions: large build\n");
    positions_setup(1);
    set_listing(16383, 0x01, 1, 0xFFFF);
    set_listing(16382, 0x01, 1, 4096 + 5);
    set_security(4095, 1, 30, 30);
    quote_all(16382, 16383);
    s = order(1, 0, 3, 16383, 100, 20, 0x7500);
    expect_reason(&s, 0, "security 4095");
    s = order(1, 0, 3, 16382, 100, 25, 0x7501);
    expect_reason(&s, 0, "security 4096 + 5 is 5");
    shares_are(4095, 0, 20, 0, "large build security 4095");
    shares_are(5, 0, 25, 0, "large build security 5");

    /* Groups on two lanes in one cycle meet the limit in serial order */
    for (int i = 0; i < 2; i++) {
        for (int lane = 0; lane < 2; lane++)
            g[2 * lane + i] = send_on(lane, leg_beat0(i, 2, 0, 0, 3, 16383), 100, 3, 0x7510 + (uint64_t)lane, 4, 1,
                                      0, 0);
        a = now;
        next(4);
    }
    for (int i = 0; i < 2; i++) {
        expect_leg(0, &g[i], a, i, 0, "lane 0 group takes 6");
        expect_leg(1, &g[2 + i], a, i, 24, "lane 1 group finds 26 reserved");
    }
    reg(0x0500, 4095);
    next(20);
    share_read();
    next(20);
    snapshot_is(0, 26, 0, "large build snapshot");
    reg(0x0500, 4096);
    share_read();
    next(20);
    snapshot_is(0, 0, 0, "SEC_INDEX 4096 reads zero");
}

/* Square root */
static void test_sqrt(void)
{
    printf("square root boundaries\n");
    static const uint64_t roots[] = {0, 1, 2, 3, 255, 256, 4095, 4096, 65535, 65536, 1048575, 16777215};
    int ok = 1;
    for (size_t i = 0; i < sizeof(roots) / sizeof(roots[0]); i++) {
        uint64_t r = roots[i];
        uint64_t sq = r * r;
        if (isqrt48(sq) != r)
            ok = 0;
        if (r > 0 && isqrt48(sq - 1) != r - 1)
            ok = 0;
        if (r < 16777215 && isqrt48(sq + 2 * r) != r)
            ok = 0;
    }
    check(ok, "sqrt on squares and their neighbours");
    check(isqrt48(0xFFFFFFFFFFFFULL) == 16777215, "sqrt of 2^48 - 1");
    check(isqrt48(3) == 1 && isqrt48(8) == 2 && isqrt48(888379) == 942, "sqrt small values");

    uint64_t x = 0x123456789ULL;
    ok = 1;
    for (int i = 0; i < 100000; i++) {
        x = x * 6364136223846793005ULL + 1442695040888963407ULL;
        uint64_t v = x >> 16;
        uint64_t r = isqrt48(v);
        if (!((u128)r * r <= v && (u128)(r + 1) * (r + 1) > v))
            ok = 0;
    }
    check(ok, "sqrt on 100000 random radicands");
}

/* Limit-up and limit-down plan */
static void status_on(int lane, int instrument, int state, int extension, uint32_t reference, uint32_t low,
                      uint32_t high, int nbeats, int keep_ok)
{
    uint64_t beat[4] = {0x32 | ((uint64_t)state << 8) | ((uint64_t)extension << 12) | ((uint64_t)reference << 16) |
                            ((uint64_t)instrument << 48),
                        (uint64_t)low | ((uint64_t)high << 32), 0, 0};
    for (int i = nbeats; i < 4; i++)
        beat[i] = 0;
    svBitVecVal words[8];
    pack(words, beat);
    mrg_model_md(lane, now, words, nbeats, keep_ok);
}

static void status(int instrument, int state, int extension, uint32_t reference, uint32_t low, uint32_t high)
{
    status_on(0, instrument, state, extension, reference, low, high, 4, 1);
    next(1);
}

static void md_on(int lane, int type, int instrument, uint32_t price, uint32_t other)
{
    uint64_t beat[4] = {(uint64_t)type | ((uint64_t)instrument << 48), (uint64_t)price | ((uint64_t)other << 32), 0, 0};
    svBitVecVal words[8];
    pack(words, beat);
    mrg_model_md(lane, now, words, 4, 1);
}

static void trade(int instrument, uint32_t price)
{
    md(0x30, instrument, price, 1);
    next(1);
}

static void plan_class(int index, int max_width, uint32_t fraction, uint32_t step, uint32_t minimum)
{
    reg(0x0300, index);
    reg(0x0304, 4);
    reg(0x0308, 0x300);
    reg(0x030C, 0);
    reg(0x0310, max_width);
    reg(0x0318, fraction);
    reg(0x031C, step);
    reg(0x0320, minimum);
    reg(0x0314, 1);
}

/* Pop every queued plan write and keep the last one of an instrument, returning how many it had */
static int last_plan(int instrument, int *state, uint32_t *low, uint32_t *high, long long *cycle)
{
    int found = 0, ins, st, lo, hi;
    long long c;
    while (mrg_model_plan_write(&ins, &st, &lo, &hi, &c)) {
        if (ins != instrument)
            continue;
        found++;
        *state = st;
        *low = (uint32_t)lo;
        *high = (uint32_t)hi;
        *cycle = c;
    }
    return found;
}

static void drain_plans(void)
{
    int state;
    uint32_t low, high;
    long long cycle;
    last_plan(-1, &state, &low, &high, &cycle);
}

static void expect_plan(int instrument, int state, uint32_t low, uint32_t high, long long cycle, const char *name)
{
    int got_state = -1;
    uint32_t got_low = 0, got_high = 0;
    long long got_cycle = 0;
    int found = last_plan(instrument, &got_state, &got_low, &got_high, &got_cycle);
    int ok = found == 1 && got_state == state && got_low == low && got_high == high && (cycle < 0 || got_cycle == cycle);
    if (!ok)
        printf("  %s: %d writes, last state %d [%u, %u] at %lld, expected state %d [%u, %u] at %lld\n", name, found,
               got_state, got_low, got_high, got_cycle, state, low, high, cycle);
    check(ok, name);
}

static void collar_is(uint32_t price, uint32_t extension, uint32_t fraction, uint32_t step, uint32_t minimum,
                      uint32_t low, uint32_t high, const char *name)
{
    class_t c;
    memset(&c, 0, sizeof(c));
    c.auc_fraction = fraction;
    c.auc_step = step;
    c.auc_min = minimum;
    uint32_t got_low, got_high;
    auction_edges(price, extension, &c, &got_low, &got_high);
    int ok = got_low == low && got_high == high;
    if (!ok)
        printf("  %s: [%u, %u], expected [%u, %u]\n", name, got_low, got_high, low, high);
    check(ok, name);
}

static void test_plan_collar(void)
{
    printf("plan: collar arithmetic\n");
    collar_is(1000, 2, 0x0CCD, 0x0290, 0, 930, 1070, "Edges example, f = 0x11ED and r = 70");
    collar_is(1, 0, 0x8000, 0, 0, 0, 2, "one half rounds up");
    collar_is(1, 0, 0x7FFF, 0, 0, 1, 1, "just below one half rounds down");
    collar_is(3, 0, 0x8000, 0, 0, 1, 5, "1.5 rounds to 2");
    collar_is(1000, 2, 0x0800, 0x0400, 0, 937, 1063, "62.5 through the step rounds to 63");
    collar_is(100000, 1, 0xF000, 0x1000, 0, 2, 199998, "a + e * s of exactly 2^16 saturates");
    collar_is(100000, 7, 0xFFFF, 0xFFFF, 0, 2, 199998, "largest a, s and e saturate");
    collar_is(100000, 0, 0xFFFF, 0, 0, 2, 199998, "a alone at 2^16 - 1");
    collar_is(1000, 0, 0x0CCD, 0, 80, 920, 1080, "r of 50 raised to m");
    collar_is(1000, 0, 0x0CCD, 0, 50, 950, 1050, "m equal to r");
    collar_is(1000, 0, 0x0CCD, 0, 51, 949, 1051, "m one above r");
    collar_is(0xFFFFFFFFu, 0, 0x0001, 0, 0, 0xFFFEFFFFu, 0xFFFFFFFFu, "P of 2^32 - 1, high saturates");
    collar_is(0xFFFFFFFFu, 7, 0xFFFF, 0xFFFF, 0, 0x10000, 0xFFFFFFFFu, "48-bit product");
    collar_is(0xFFFFFF00u, 0, 0, 0, 0xFF, 0xFFFFFE01u, 0xFFFFFFFFu, "high exactly 2^32 - 1");
    collar_is(0xFFFFFF00u, 0, 0, 0, 0x100, 0xFFFFFE00u, 0xFFFFFFFFu, "high one past 2^32 - 1");
    collar_is(10, 0, 0, 0, 50, 0, 60, "P below w");
    collar_is(50, 0, 0, 0, 50, 0, 100, "P equal to w");
    collar_is(51, 0, 0, 0, 50, 1, 101, "P one above w");
    collar_is(1, 7, 0xFFFF, 0xFFFF, 0xFFFFFFFFu, 0, 0xFFFFFFFFu, "m of 2^32 - 1");
    collar_is(1000, 0, 0, 0, 0, 1000, 1000, "zero class, collar 0 ticks wide");
}

static void test_plan_status(void)
{
    uint32_t low, high;
    int state;
    long long cycle;

    printf("plan: malformed statuses\n");
    mrg_model_init(0);
    now = 100;
    plan_class(0, 500, 0x0CCD, 0x0290, 0);
    check(mrg_model_plan_state(30) == 0 && mrg_model_plan_state(2047) == 0, "UNKNOWN after reset");
    next(3000);
    drain_bands();
    drain_plans();
    mark_counters();

    static const struct {
        int instrument, state, extension;
        uint32_t reference, low, high;
        int nbeats, keep_ok;
        const char *name;
    } bad[] = {
        {30, 3, 0, 1000, 0, 0, 3, 1, "three beats"},
        {30, 3, 0, 1000, 0, 0, 5, 1, "five beats"},
        {30, 3, 0, 1000, 0, 0, 4, 0, "tkeep"},
        {2048, 3, 0, 1000, 0, 0, 4, 1, "instrument at the count"},
        {30, 0, 0, 1000, 990, 1010, 4, 1, "state 0"},
        {30, 5, 0, 1000, 990, 1010, 4, 1, "state 5"},
        {30, 15, 0, 1000, 990, 1010, 4, 1, "state 15"},
        {30, 3, 8, 1000, 0, 0, 4, 1, "extension 8"},
        {30, 1, 15, 0, 0, 0, 4, 1, "extension 15 in NONE"},
        {30, 3, 2, 0, 990, 1010, 4, 1, "AUCTION with P zero"},
        {30, 2, 0, 1000, 0, 0, 4, 1, "CONTINUOUS with high zero"},
        {30, 2, 0, 1000, 1011, 1010, 4, 1, "CONTINUOUS with low above high"},
    };
    int count_bad = (int)(sizeof(bad) / sizeof(bad[0]));
    int timing_ok = 1;
    for (int i = 0; i < count_bad; i++) {
        long long a = now;
        status_on(0, bad[i].instrument, bad[i].state, bad[i].extension, bad[i].reference, bad[i].low, bad[i].high,
                  bad[i].nbeats, bad[i].keep_ok);
        next(4);
        timing_ok &= mrg_model_counter_at(15, a) == i && mrg_model_counter_at(15, a + 1) == i + 1;
    }
    check(delta(7) == count_bad && delta(15) == count_bad && delta(6) == 0 && delta(14) == 0,
          "each malformed status in MD_MALFORMED and ST_MALFORMED");
    check(timing_ok, "malformed status counted at its tlast");
    md(0x30, 30, 0, 1);
    next(4);
    md(0x33, 30, 10, 10);
    next(4);
    check(delta(7) == count_bad + 2 && delta(15) == count_bad, "other market data not in ST_MALFORMED");
    int instrument, valid, lo, hi;
    check(mrg_model_plan_write(&instrument, &state, &lo, &hi, &cycle) == 0, "no plan write");

    printf("plan: well-formed corners\n");
    long long a = now;
    status(30, 2, 0, 0, 1000, 1000);
    next(3);
    expect_plan(30, 2, 1000, 1000, a + 36, "CONTINUOUS with low equal to high");
    check(mrg_model_counter_at(14, a + 2) == 0 && mrg_model_counter_at(14, a + 3) == 1 &&
              mrg_model_counter_at(6, a + 3) == counter_mark[6] + 1,
          "status counted at its merge");
    a = now;
    status(30, 1, 7, 0, 5, 3);
    next(3);
    expect_plan(30, 1, 0, 0, a + 36, "NONE ignores P and edges");
    a = now;
    status(30, 4, 7, 0, 990, 1010);
    next(3);
    expect_plan(30, 4, 0, 0, a + 36, "HALTED writes zero edges");
    a = now;
    status(30, 3, 7, 1, 0, 0);
    next(3);
    expect_plan(30, 3, 1, 1, a + 36, "AUCTION with P of 1 and e of 7");
    a = now;
    status(30, 2, 0, 0, 0, 1);
    next(3);
    expect_plan(30, 2, 0, 1, a + 36, "CONTINUOUS with low zero");
    a = now;
    status(30, 3, 2, 1000, 5, 3);
    next(3);
    expect_plan(30, 3, 930, 1070, a + 36, "AUCTION, Edges example through the merge");
    check(delta(6) == 6 && delta(14) == 6 && delta(7) == count_bad + 2, "well-formed statuses in MD_APPLIED");
    check(mrg_model_plan_state(30) == 3 && mrg_model_vol_gap(30), "last status AUCTION, gap set");
    check(!mrg_model_band_write(&instrument, &valid, &lo, &hi, &cycle), "statuses write no band");

    /* Merge slots shared with trades, one per cycle */
    a = now;
    md(0x31, 31, 100, 100);
    status_on(0, 31, 2, 0, 0, 90, 110, 4, 1);
    next(1);
    status_on(0, 31, 1, 0, 0, 0, 0, 4, 1);
    next(10);
    int found = last_band(31, &valid, &low, &high, &cycle);
    check(found && cycle == a + 36, "quote merges in A + 2");
    state = -1;
    int writes = 0, in_order = 1;
    long long due[2] = {a + 37, a + 38};
    while (mrg_model_plan_write(&instrument, &state, &lo, &hi, &cycle)) {
        in_order &= writes < 2 && instrument == 31 && cycle == due[writes] && state == (writes ? 1 : 2);
        writes++;
    }
    check(in_order && writes == 2, "statuses behind a quote take the next merge slots");
}

static void plan_setup(int build)
{
    mrg_model_init(build);
    now = 100;
    plan_class(0, 500, 0x0CCD, 0x0290, 0);
    plan_class(1, 50, 0x0CCD, 0x0290, 0);
    set_account(3, MAX63, MAX63, MAX63, MAX63, 0, 0);
    set_account(5, 0, MAX63, MAX63, MAX63, 0, 0);
    set_instrument(20, 0x01, 1, 1000, MAX63);
    set_instrument(21, 0x05, 1, 1000, MAX63);
    set_instrument(22, 0x01, 1, 1000, MAX63);
    set_instrument(23, 0x01, 1, 1000, MAX63);
    set_instrument(24, 0x11, 1, 1000, MAX63);
    set_instrument(25, 0x01, 1, 1000, MAX63);
    set_instrument(27, 0x01, 1, 1000, MAX63);
    for (int i = 20; i <= 25; i++) {
        md(0x31, i, 1000, 1000);
        next(1);
    }
    md(0x31, 27, 2000, 2000);
    next(3000);
    drain_bands();
    drain_plans();
}

/* Two legs on lane 0, session 0, four cycles apart */
static long long legs_on(sent_t *g, int account, int sell0, int instrument0, uint32_t price0, int sell1,
                         int instrument1, uint32_t price1, uint64_t id)
{
    g[0] = leg(0, 2, sell0, account, instrument0, price0, 1, id);
    next(4);
    g[1] = leg(1, 2, sell1, account, instrument1, price1, 1, id);
    long long a = now;
    next(4);
    return a;
}

static void test_plan_checks(void)
{
    sent_t s, t, g[2];
    long long a;
    long long rejects_before[29];

    printf("plan: checks in each state\n");
    plan_setup(0);
    mark_counters();
    for (int c = 0; c < 29; c++)
        rejects_before[c] = reject_count[c] + group_rejects[c];

    /* UNKNOWN */
    s = order(1, 0, 3, 23, 1400, 1, 0xB000);
    expect_reason(&s, 0, "UNKNOWN without PLAN_REQUIRED is not checked");
    s = order(1, 0, 3, 21, 1000, 1, 0xB001);
    expect_reason(&s, HALTED, "UNKNOWN with PLAN_REQUIRED buy");
    s = order(1, 1, 3, 21, 1000, 1, 0xB002);
    expect_reason(&s, HALTED, "UNKNOWN with PLAN_REQUIRED sell");
    s = order(1, 0, 3, 21, 1600, 1, 0xB003);
    expect_reason(&s, 11, "PRICE_BAND before HALTED");
    s = order(1, 0, 3, 21, 1000, 1001, 0xB004);
    expect_reason(&s, 12, "MAX_QTY before HALTED");
    s = order(1, 0, 5, 21, 1000, 1, 0xB005);
    expect_reason(&s, 16, "OPEN_BUY before HALTED");
    s = order(1, 0, 3, 21, 1000, 1, 0xB000);
    expect_reason(&s, 6, "DUPLICATE before HALTED");

    /* NONE */
    status(21, 1, 0, 0, 0, 0);
    next(40);
    s = order(1, 0, 3, 21, 1400, 1, 0xB010);
    expect_reason(&s, 0, "NONE is not checked");

    /* CONTINUOUS, at each published edge and one tick beyond */
    status(25, 2, 0, 0, 990, 1010);
    next(40);
    static const struct {
        int sell;
        uint32_t price;
        int reason;
        const char *name;
    } edge[] = {
        {0, 1010, 0, "buy at the high edge"},         {0, 1011, LIMIT_UP, "buy one above the high edge"},
        {1, 990, 0, "sell at the low edge"},          {1, 989, LIMIT_DOWN, "sell one below the low edge"},
        {0, 600, 0, "buy below the low edge passes"}, {1, 1400, 0, "sell above the high edge passes"},
    };
    for (int i = 0; i < 6; i++) {
        s = order(1, edge[i].sell, 3, 25, edge[i].price, 1, 0xB020 + (uint64_t)i);
        expect_reason(&s, edge[i].reason, edge[i].name);
    }
    s = order(1, 0, 5, 25, 1011, 1, 0xB030);
    expect_reason(&s, 16, "OPEN_BUY before LIMIT_UP");
    s = order(1, 0, 3, 25, 1000, 1, 0xB031);
    expect_reason(&s, 0, "order to replace");
    next(10);
    s = order(3, 0, 3, 25, 1011, 1, 0xB031);
    expect_reason(&s, LIMIT_UP, "replace above the high edge");
    s = order(3, 0, 3, 25, 1010, 2, 0xB031);
    expect_reason(&s, 0, "replace at the high edge");

    /* AUCTION: the collar, and the band in every state */
    a = now;
    status(20, 3, 2, 1000, 0, 0);
    status(24, 3, 7, 1000, 0, 0);
    next(40);
    expect_plan(20, 3, 930, 1070, a + 36, "collar of 20");
    s = order(1, 0, 3, 20, 1070, 1, 0xB040);
    expect_reason(&s, 0, "buy at the collar high");
    s = order(1, 0, 3, 20, 1071, 1, 0xB041);
    expect_reason(&s, LIMIT_UP, "buy above the collar");
    s = order(1, 1, 3, 20, 929, 1, 0xB042);
    expect_reason(&s, LIMIT_DOWN, "sell below the collar");
    s = order(1, 1, 3, 20, 930, 1, 0xB043);
    expect_reason(&s, 0, "sell at the collar low");
    s = order(1, 0, 3, 24, 1100, 1, 0xB044);
    expect_reason(&s, 11, "inside the collar [880, 1120], outside the band [950, 1050]");
    s = order(1, 0, 3, 24, 1121, 1, 0xB045);
    expect_reason(&s, 11, "outside both, PRICE_BAND wins");
    s = order(1, 0, 3, 24, 1050, 1, 0xB046);
    expect_reason(&s, 0, "inside both");
    s = order(1, 0, 3, 20, 1000, 1, 0xB047);
    expect_reason(&s, 0, "order to halt");

    /* HALTED: every new order and replace, never a cancel */
    status(20, 4, 0, 0, 0, 0);
    next(40);
    check(mrg_model_plan_state(20) == 4 && mrg_model_vol_gap(20), "HALTED sets the gap");
    s = order(1, 0, 3, 20, 1000, 1, 0xB050);
    expect_reason(&s, HALTED, "buy in HALTED");
    s = order(1, 1, 3, 20, 1000, 1, 0xB051);
    expect_reason(&s, HALTED, "sell in HALTED");
    s = order(3, 0, 3, 20, 1000, 2, 0xB047);
    expect_reason(&s, HALTED, "replace in HALTED");
    s = order(1, 0, 3, 20, 1000, 1001, 0xB052);
    expect_reason(&s, 12, "MAX_QTY before HALTED");
    s = order(2, 0, 3, 20, 0, 0, 0xB047);
    expect_reason(&s, 0, "cancel in HALTED");

    printf("plan: groups\n");
    a = legs_on(g, 3, 0, 20, 1000, 0, 25, 1011, 0xB100);
    expect_pair(g, a, HALTED, "one leg halted, one above the edge");
    a = legs_on(g, 3, 0, 25, 1011, 1, 25, 989, 0xB101);
    expect_pair(g, a, LIMIT_UP, "LIMIT_UP and LIMIT_DOWN");
    a = legs_on(g, 3, 1, 25, 990, 1, 25, 989, 0xB102);
    expect_pair(g, a, LIMIT_DOWN, "second leg below the edge");
    a = legs_on(g, 5, 0, 25, 1011, 1, 25, 990, 0xB103);
    expect_pair(g, a, 16, "OPEN_BUY of the group before LIMIT_UP of a leg");
    a = legs_on(g, 5, 0, 20, 1000, 1, 25, 990, 0xB106);
    expect_pair(g, a, 16, "OPEN_BUY of the group before HALTED of a leg");
    a = legs_on(g, 3, 0, 20, 1000, 0, 24, 1100, 0xB104);
    expect_pair(g, a, 11, "PRICE_BAND of a leg before HALTED of another");
    a = legs_on(g, 3, 0, 20, 1000, 1, 25, 990, 0xB031);
    expect_pair(g, a, 6, "DUPLICATE before HALTED");
    a = legs_on(g, 3, 0, 25, 1010, 1, 25, 990, 0xB105);
    expect_pair(g, a, 0, "both legs at the edges");

    printf("plan: visibility\n");
    long long a_md = now;
    status(22, 2, 0, 0, 990, 1010);
    now = a_md + 35;
    s = send(1, 0, 0, 3, 22, 1050, 1, 0xB200, 4, 1, 0, 0);
    now = a_md + 36;
    t = send(1, 0, 0, 3, 22, 1050, 1, 0xB201, 4, 1, 0, 0);
    next(4);
    expect_reason(&s, 0, "old plan entry at A = U + 33");
    expect_reason(&t, LIMIT_UP, "new plan entry at A = U + 34");
    next(40);

    a_md = now;
    status(23, 4, 0, 0, 0, 0);
    now = a_md + 32;
    g[0] = leg(0, 2, 0, 3, 25, 1000, 1, 0xB202);
    now = a_md + 36;
    g[1] = leg(1, 2, 0, 3, 23, 1000, 1, 0xB202);
    a = now;
    next(4);
    expect_pair(g, a, HALTED, "leg at A = U + 34 sees HALTED");
    a_md = now;
    status(23, 1, 0, 0, 0, 0);
    now = a_md + 35;
    g[0] = leg(0, 2, 0, 3, 23, 1000, 1, 0xB203);
    now = a_md + 39;
    g[1] = leg(1, 2, 0, 3, 25, 1000, 1, 0xB203);
    a = now;
    next(4);
    expect_pair(g, a, HALTED, "leg at A = U + 33 still sees HALTED");

    printf("plan: re-band sweep re-collars\n");
    a = now;
    status(27, 3, 0, 2000, 0, 0);
    next(40);
    expect_plan(27, 3, 1900, 2100, a + 36, "collar of 27, r of 100.5 rounded up");
    s = order(1, 0, 3, 27, 2150, 1, 0xB300);
    expect_reason(&s, LIMIT_UP, "above the first collar");
    a = legs_on(g, 3, 0, 20, 1000, 0, 27, 2150, 0xB302);
    expect_pair(g, a, HALTED, "one leg halted, one above the collar");
    a = legs_on(g, 3, 1, 27, 1850, 0, 27, 2100, 0xB303);
    expect_pair(g, a, LIMIT_DOWN, "one leg below the collar, one at its high");
    plan_class(0, 500, 0x1999, 0x0290, 0);
    long long w = now - 1;
    next(2200);
    int instrument, state, lo, hi, writes = 0, auctions = 0, sweep_ok = 1;
    long long cycle;
    while (mrg_model_plan_write(&instrument, &state, &lo, &hi, &cycle)) {
        writes++;
        sweep_ok &= state == 3 && cycle >= w + 3 + 34 && cycle <= w + 3 + 34 + 2048;
        if (instrument == 27)
            sweep_ok &= lo == 1800 && hi == 2200;
        if (instrument == 24)
            sweep_ok &= lo == 880 && hi == 1120;
        if (instrument == 20)
            sweep_ok = 0;
    }
    for (int i = 0; i < 2048; i++)
        auctions += mrg_model_plan_state(i) == 3;
    check(sweep_ok && writes == auctions && auctions == 2, "class commit re-collars every instrument in AUCTION");
    s = order(1, 0, 3, 27, 2150, 1, 0xB301);
    expect_reason(&s, 0, "inside the new collar");

    /* Moving 24 to class 0 re-collars it with f = 0x1999 + 7 * 0x0290 */
    reg(0x0100, 24);
    reg(0x0104, 0x01);
    reg(0x0118, 1);
    next(2200);
    expect_plan(24, 3, 830, 1170, -1, "instrument commit re-collars with the new class");
    check(mrg_model_plan_state(24) == 3, "instrument commit keeps the last status");

    printf("plan: counters\n");
    int counters_ok = 1;
    for (int c = 26; c <= 28; c++) {
        long long want = reject_count[c] + group_rejects[c] - rejects_before[c];
        if (delta(32 + c) != want) {
            printf("  REJECT_%d: %lld, expected %lld\n", c, delta(32 + c), want);
            counters_ok = 0;
        }
        counters_ok &= want > 0;
    }
    check(counters_ok, "REJECT_26 to REJECT_28");
    check(mrg_model_pending() == 0, "no output left");
}

static int vol_is(int instrument, int gap, int last_valid, uint32_t last, uint32_t n, int64_t m1, uint64_t m2,
                  const char *name)
{
    const vol_t *v = &model.vol[instrument];
    int ok = mrg_model_vol_gap(instrument) == gap && v->last_valid == last_valid && v->last == last && v->n == n &&
             v->m1 == m1 && v->m2 == m2;
    if (!ok)
        printf("  %s: gap %d last %d/%u n %u m1 %lld m2 %llu, expected gap %d last %d/%u n %u m1 %lld m2 %llu\n", name,
               v->gap, v->last_valid, v->last, v->n, (long long)v->m1, (unsigned long long)v->m2, gap, last_valid,
               last, n, (long long)m1, (unsigned long long)m2);
    check(ok, name);
    return ok;
}

static void test_plan_gap(void)
{
    int valid;
    uint32_t low, high;
    long long cycle;

    printf("plan: gap flag across an auction\n");
    plan_setup(0);
    trade(26, 1000);
    trade(26, 1002);
    trade(26, 1001);
    trade(26, 1004);
    next(10);
    vol_is(26, 0, 1, 1004, 3, 4, 14, "warm-up before the auction");
    check(last_band(26, &valid, &low, &high, &cycle) && valid && low == 999 && high == 1009, "band before");

    status(26, 3, 1, 1100, 0, 0);
    next(10);
    vol_is(26, 1, 0, 1004, 3, 4, 14, "AUCTION sets gap and clears last_valid");
    check(!last_band(26, &valid, &low, &high, &cycle), "AUCTION writes no band");
    trade(26, 1200);
    next(10);
    vol_is(26, 1, 0, 1200, 3, 4, 14, "late print moves the last price only");
    check(model.vol[26].ref == 1200 && model.vol[26].ref_valid, "late print moves ref");
    check(last_band(26, &valid, &low, &high, &cycle) && valid && low == 1195 && high == 1205,
          "late print writes the band on the unchanged variance");
    trade(26, 1180);
    md(0x31, 26, 1210, 1220);
    next(10);
    vol_is(26, 1, 0, 1180, 3, 4, 14, "second late print and a quote");
    check(model.vol[26].ref == 1215, "quote in the gap sets ref");
    drain_bands();

    status(26, 2, 0, 0, 1000, 1400);
    next(10);
    vol_is(26, 0, 0, 1180, 3, 4, 14, "CONTINUOUS clears gap, last_valid stays clear");
    check(!last_band(26, &valid, &low, &high, &cycle), "CONTINUOUS writes no band");
    trade(26, 1300);
    next(10);
    vol_is(26, 0, 1, 1300, 3, 4, 14, "reopening print only sets the last price");
    trade(26, 1301);
    next(10);
    vol_is(26, 0, 1, 1301, 4, 5, 15, "next trade enters the variance");

    status(26, 4, 0, 0, 0, 0);
    trade(26, 1350);
    status(26, 1, 0, 0, 0, 0);
    trade(26, 1360);
    trade(26, 1359);
    next(10);
    vol_is(26, 0, 1, 1359, 5, 4, 16, "HALTED and NONE skip the gap the same way");
    status(26, 2, 0, 0, 1000, 1400);
    next(10);
    vol_is(26, 0, 1, 1359, 5, 4, 16, "CONTINUOUS outside a gap changes nothing");

    printf("plan: statuses and trades in one cycle on two lanes\n");
    mrg_model_init(1);
    now = 100;
    mark_counters();
    md_on(0, 0x30, 100, 1000, 1);
    next(1);
    md_on(0, 0x30, 100, 1001, 1);
    next(10);
    vol_is(100, 0, 1, 1001, 1, 1, 1, "two trades");
    status_on(0, 100, 3, 0, 1000, 0, 0, 4, 1);
    md_on(1, 0x30, 100, 1300, 1);
    next(10);
    vol_is(100, 1, 0, 1300, 1, 1, 1, "status on lane 0 merges before the trade on lane 1");
    md_on(0, 0x30, 100, 1301, 1);
    status_on(1, 100, 2, 0, 0, 1000, 2000, 4, 1);
    next(10);
    vol_is(100, 0, 0, 1301, 1, 1, 1, "trade on lane 0 is a late print, then CONTINUOUS");
    md_on(0, 0x30, 100, 1302, 1);
    md_on(1, 0x30, 100, 1303, 1);
    next(10);
    vol_is(100, 0, 1, 1303, 2, 2, 2, "reopening print, then a change");
    md_on(0, 0x30, 100, 1305, 1);
    status_on(1, 100, 4, 0, 0, 0, 0, 4, 1);
    next(10);
    vol_is(100, 1, 0, 1305, 3, 4, 6, "trade on lane 0 before HALTED on lane 1");
    check(delta(6) == 10 && delta(14) == 3 && mrg_model_plan_state(100) == 4, "MD_APPLIED and ST_APPLIED");

    printf("plan: reset in mid-session\n");
    plan_setup(0);
    status(20, 4, 0, 0, 0, 0);
    status(21, 3, 0, 1000, 0, 0);
    next(40);
    sent_t s = order(1, 0, 3, 20, 1000, 1, 0xC000);
    expect_reason(&s, HALTED, "halted before the reset");
    plan_setup(0);
    check(mrg_model_plan_state(20) == 0 && mrg_model_plan_state(21) == 0 && !mrg_model_vol_gap(20),
          "reset forgets every status");
    s = order(1, 0, 3, 20, 1400, 1, 0xC001);
    expect_reason(&s, 0, "UNKNOWN without PLAN_REQUIRED acts as NONE");
    s = order(1, 0, 3, 21, 1000, 1, 0xC002);
    expect_reason(&s, HALTED, "UNKNOWN with PLAN_REQUIRED fails closed");
    status(21, 2, 0, 0, 990, 1010);
    next(40);
    s = order(1, 0, 3, 21, 1000, 1, 0xC003);
    expect_reason(&s, 0, "first status after the reset");
    s = order(1, 0, 3, 21, 1011, 1, 0xC004);
    expect_reason(&s, LIMIT_UP, "edges of the first status");
    check(mrg_model_pending() == 0, "no output left");
}

/* Self-trade prevention */
static long long stp_tally[2];

/* Write ACC_STP as given and commit the account without limits */
static void set_stp(int account, uint32_t value)
{
    reg(0x0234, value);
    set_account(account, MAX63, MAX63, MAX63, MAX63, 0, 0);
}

static void set_groups(int account, int group, int previous)
{
    set_stp(account, (uint32_t)group | ((uint32_t)previous << 8));
}

/* Instruments 20 to 31 banded around 100, accounts 3 and 4 in group 1, 5 in group 2 and 6 in none */
static void stp_setup(int build)
{
    mrg_model_init(build);
    now = 100;
    set_class(0, 4, 0x300, 0, 50);
    for (int i = 20; i <= 31; i++)
        set_listing(i, 0x01, 1, i);
    quote_all(20, 31);
    set_groups(3, 1, 0);
    set_groups(4, 1, 0);
    set_groups(5, 2, 0);
    set_groups(6, 0, 0);
    mark_counters();
    for (int c = 0; c < 2; c++)
        stp_tally[c] = reject_count[SELF_TRADE + c] + group_rejects[SELF_TRADE + c];
}

static int level_is(int instrument, int slot, int group, int sell, uint32_t price, int live, const char *name)
{
    int got[4] = {mrg_model_stp_live(instrument, slot), mrg_model_stp_tag(instrument, slot, 0),
                  mrg_model_stp_tag(instrument, slot, 1), mrg_model_stp_tag(instrument, slot, 2)};
    int ok = got[0] == live && got[1] == (live ? group : 0) && got[2] == (live ? sell : 0) &&
             (uint32_t)got[3] == (live ? price : 0);
    if (!ok)
        printf("  %s: slot %d of %d holds group %d side %d price %u count %d, expected %d %d %u %d\n", name, slot,
               instrument, got[1], got[2], (uint32_t)got[3], got[0], group, sell, price, live);
    check(ok, name);
    return ok;
}

static int free_slots(int instrument)
{
    int count = 0;
    for (int k = 0; k < STP_SLOTS; k++)
        count += mrg_model_stp_live(instrument, k) == 0;
    return count;
}

/* STP_READ with W the current cycle, of the STP_INDEX last written */
static void stp_read(void)
{
    mrg_model_write(now, 0x0604, 0);
    next(1);
}

static uint32_t level_word(int group, int sell, int live)
{
    return (uint32_t)live | ((uint32_t)group << 24) | ((uint32_t)sell << 31);
}

static int snap_is(int slot, uint32_t price, uint32_t level, const char *name)
{
    long long got[2] = {mrg_model_stp_snapshot(slot, 0), mrg_model_stp_snapshot(slot, 1)};
    int ok = got[0] == (long long)price && got[1] == (long long)level;
    if (!ok)
        printf("  %s: slot %d reads 0x%08llx 0x%08llx, expected 0x%08x 0x%08x\n", name, slot,
               (unsigned long long)got[0], (unsigned long long)got[1], price, level);
    check(ok, name);
    return ok;
}

/* REJECT_29 and REJECT_30 against the rejects scored since stp_setup */
static void stp_counters_are(const char *name)
{
    long long want[2];
    for (int c = 0; c < 2; c++)
        want[c] = reject_count[SELF_TRADE + c] + group_rejects[SELF_TRADE + c] - stp_tally[c];
    int ok = delta(32 + SELF_TRADE) == want[0] && delta(32 + STP_LEVELS) == want[1];
    if (!ok)
        printf("  %s: REJECT_29 %lld, REJECT_30 %lld, expected %lld and %lld\n", name, delta(32 + SELF_TRADE),
               delta(32 + STP_LEVELS), want[0], want[1]);
    check(ok, name);
    check(mrg_model_pending() == 0, "no output left");
}

/* Interface specification, Self-trade prevention, Check */
static void test_stp_cross(void)
{
    sent_t s, g[2];
    long long a;

    printf("self-trade: crossing prices\n");
    stp_setup(0);
    s = order(1, 0, 3, 20, 100, 10, 0xC000);
    expect_reason(&s, 0, "group 1 buy at 100");
    level_is(20, 6, 1, 0, 100, 1, "first level in bank 3");

    /* A sell crosses a buy level at or above it */
    s = order(1, 1, 4, 20, 100, 10, 0xC001);
    expect_reason(&s, SELF_TRADE, "sell at the buy level");
    s = order(1, 1, 4, 20, 99, 10, 0xC002);
    expect_reason(&s, SELF_TRADE, "sell one tick below the buy level");
    s = order(1, 1, 4, 20, 101, 10, 0xC003);
    expect_reason(&s, 0, "sell one tick above the buy level");
    level_is(20, 4, 1, 1, 101, 1, "bank 2 has the most free slots");

    /* A buy crosses a sell level at or below it */
    s = order(1, 0, 3, 20, 101, 10, 0xC004);
    expect_reason(&s, SELF_TRADE, "buy at the sell level");
    s = order(1, 0, 3, 20, 102, 10, 0xC005);
    expect_reason(&s, SELF_TRADE, "buy one tick above the sell level");
    s = order(1, 0, 4, 20, 100, 10, 0xC006);
    expect_reason(&s, 0, "buy one tick below the sell level");
    level_is(20, 6, 1, 0, 100, 2, "another account of the group joins the level");
    level_is(20, 7, 0, 0, 0, 0, "bank 3 slot 1 still free");

    /* Replaces at their new price */
    s = order(3, 0, 3, 20, 101, 10, 0xC000);
    expect_reason(&s, SELF_TRADE, "replace onto the sell level");
    s = order(3, 0, 3, 20, 99, 10, 0xC000);
    expect_reason(&s, 0, "replace to 99");
    level_is(20, 2, 1, 0, 99, 1, "pending term claims bank 1");
    level_is(20, 6, 1, 0, 100, 2, "live term keeps its level");

    /* A cancel with a crossing side and price in its ignored fields */
    s = order(2, 0, 4, 20, 150, 0, 0xC003);
    expect_reason(&s, 0, "cancel is never checked");
    level_is(20, 4, 1, 1, 101, 1, "pending cancel keeps the level");

    /* Other groups and group 0 */
    s = order(1, 1, 5, 20, 100, 10, 0xC007);
    expect_reason(&s, 0, "group 2 sell through the group 1 buy");
    level_is(20, 0, 2, 1, 100, 1, "group 2 level in bank 0");
    s = order(1, 0, 5, 20, 100, 10, 0xC008);
    expect_reason(&s, SELF_TRADE, "group 2 buy at its own sell");
    s = order(1, 0, 6, 20, 150, 10, 0xC009);
    expect_reason(&s, 0, "group 0 buy through every sell");
    s = order(1, 1, 6, 20, 50, 10, 0xC00A);
    expect_reason(&s, 0, "group 0 sell through every buy");
    check(free_slots(20) == 4, "group 0 holds no level");
    s = order(1, 0, 6, 21, 120, 10, 0xC00B);
    expect_reason(&s, 0, "group 0 buy on 21");
    s = order(1, 1, 3, 21, 110, 10, 0xC00C);
    expect_reason(&s, 0, "group 1 sell through the group 0 buy");
    level_is(21, 6, 1, 1, 110, 1, "group 1 level on 21");

    /* Every lower reason wins */
    printf("self-trade: precedence\n");
    set_security(22, 1, 5, 5);
    s = order(1, 1, 3, 22, 100, 1, 0xC010);
    expect_reason(&s, 0, "sell of 1 on an enabled security");
    s = order(1, 0, 4, 22, 100, 10, 0xC011);
    expect_reason(&s, POSITION_LONG, "POSITION_LONG before SELF_TRADE");
    s = order(1, 0, 4, 22, 100, 5, 0xC012);
    expect_reason(&s, SELF_TRADE, "SELF_TRADE within the share limit");
    status(23, 2, 0, 0, 90, 110);
    next(40);
    s = order(1, 1, 3, 23, 105, 1, 0xC013);
    expect_reason(&s, 0, "sell at 105 inside the edges");
    s = order(1, 0, 4, 23, 111, 1, 0xC014);
    expect_reason(&s, LIMIT_UP, "LIMIT_UP before SELF_TRADE");
    s = order(1, 0, 4, 23, 110, 1, 0xC015);
    expect_reason(&s, SELF_TRADE, "SELF_TRADE at the high edge");
    a = legs_on(g, 3, 0, 23, 111, 1, 23, 100, 0xC016);
    expect_pair(g, a, LIMIT_UP, "crossing legs, one above the edge");
    stp_counters_are("REJECT_29 and REJECT_30 after the crossing cases");
}

/* Interface specification, Self-trade prevention, Check (groups) */
static void test_stp_groups(void)
{
    sent_t s, g[4];
    long long a;

    printf("self-trade: groups\n");
    stp_setup(0);
    a = legs_on(g, 3, 0, 22, 105, 1, 22, 105, 0xC100);
    expect_pair(g, a, SELF_TRADE, "legs crossing at one price");
    a = legs_on(g, 3, 1, 22, 104, 0, 22, 105, 0xC101);
    expect_pair(g, a, SELF_TRADE, "sell leg one below the buy leg");
    a = legs_on(g, 3, 1, 22, 105, 0, 22, 104, 0xC102);
    expect_pair(g, a, 0, "sell leg one above the buy leg");
    level_is(22, 0, 1, 1, 105, 1, "leg 0 in bank 0");
    level_is(22, 2, 1, 0, 104, 1, "leg 1 in bank 1");
    a = legs_on(g, 3, 0, 23, 105, 1, 24, 100, 0xC103);
    expect_pair(g, a, 0, "legs on two instruments do not cross");
    level_is(23, 0, 1, 0, 105, 1, "leg 0 on 23");
    level_is(24, 2, 1, 1, 100, 1, "leg 1 on 24");
    a = legs_on(g, 6, 0, 25, 105, 1, 25, 105, 0xC104);
    expect_pair(g, a, 0, "group 0 legs are not checked");
    check(free_slots(25) == 8, "group 0 legs hold no level");

    /* Legs against live levels */
    a = legs_on(g, 4, 0, 26, 100, 0, 22, 105, 0xC105);
    expect_pair(g, a, SELF_TRADE, "leg 1 at a sell level of the group");
    a = legs_on(g, 5, 0, 22, 105, 1, 22, 104, 0xC106);
    expect_pair(g, a, SELF_TRADE, "group 2 legs crossing each other");
    a = legs_on(g, 5, 0, 22, 110, 1, 23, 90, 0xC107);
    expect_pair(g, a, 0, "group 2 legs through group 1 levels");
    level_is(22, 1, 2, 0, 110, 1, "group 2 leg 0 in bank 0 slot 1");
    level_is(23, 2, 2, 1, 90, 1, "group 2 leg 1 in bank 1");
    check(free_slots(26) == 8, "rejected group holds no level");

    /* A replace of a group gets no self-trade check */
    s = order(3, 0, 3, 22, 106, 1, 0xC102);
    expect_reason(&s, 23, "GROUP_REPLACE, not SELF_TRADE");
    s = order(3, 0, 3, 22, 90, 1, 0xC102);
    expect_reason(&s, 23, "GROUP_REPLACE at a free price");
    check(free_slots(22) == 5, "replace of a group takes no slot");

    /* Previous group alone */
    set_groups(7, 0, 1);
    a = legs_on(g, 7, 0, 27, 100, 1, 27, 100, 0xC108);
    expect_pair(g, a, SELF_TRADE, "legs crossing with only a previous group");
    a = legs_on(g, 7, 0, 22, 106, 0, 27, 100, 0xC109);
    expect_pair(g, a, SELF_TRADE, "leg through a level of the previous group");
    a = legs_on(g, 7, 0, 22, 104, 0, 27, 101, 0xC10A);
    expect_pair(g, a, 0, "previous group alone needs no slot");
    check(free_slots(22) == 5 && free_slots(27) == 8, "no level without a group");

    /* Four legs, leg j in bank j */
    static const int sides[4] = {0, 0, 1, 1};
    static const uint32_t prices[4] = {80, 81, 120, 121};
    for (int i = 0; i < 4; i++) {
        g[i] = leg(i, 4, sides[i], 3, 28, prices[i], 1, 0xC10B);
        a = now;
        next(4);
    }
    for (int i = 0; i < 4; i++)
        expect_leg(0, &g[i], a, i, 0, "four legs accepted");
    for (int i = 0; i < 4; i++)
        level_is(28, 2 * i, 1, sides[i], prices[i], 1, "leg j in slot 0 of bank j");
    for (int i = 0; i < 4; i++) {
        g[i] = leg(i, 4, i == 3, 3, 29, i == 3 ? 81 : 80 + (uint32_t)i, 1, 0xC10C);
        a = now;
        next(4);
    }
    for (int i = 0; i < 4; i++)
        expect_leg(0, &g[i], a, i, SELF_TRADE, "leg 3 sells at the price of leg 1");
    check(free_slots(29) == 8, "rejected four legs hold no level");
    stp_counters_are("REJECT_29 and REJECT_30 counted per leg");
}

/* Interface specification, Self-trade prevention, Groups (review finding S4) */
static void test_stp_moves(void)
{
    sent_t s;

    printf("self-trade: accounts moving between groups\n");
    stp_setup(0);
    set_groups(8, 1, 0);
    s = order(1, 0, 8, 24, 100, 10, 0xC200);
    expect_reason(&s, 0, "buy at 100 in group 1");
    s = order(1, 1, 3, 24, 103, 10, 0xC201);
    expect_reason(&s, 0, "group 1 sell at 103");
    level_is(24, 4, 1, 1, 103, 1, "sell at 103 in bank 2");

    /* Moved to group 2 with its buy open */
    set_groups(8, 2, 1);
    s = order(1, 1, 8, 24, 100, 10, 0xC202);
    expect_reason(&s, SELF_TRADE, "own older buy through the previous group");
    s = order(1, 0, 8, 24, 103, 10, 0xC203);
    expect_reason(&s, SELF_TRADE, "group 1 sell through the previous group");
    s = order(1, 0, 8, 24, 95, 10, 0xC204);
    expect_reason(&s, 0, "buy at 95 in group 2");
    level_is(24, 2, 2, 0, 95, 1, "new level in the new group");
    s = order(1, 1, 5, 24, 95, 10, 0xC205);
    expect_reason(&s, SELF_TRADE, "group 2 sees the moved account");

    /* The old order closes */
    s = order(2, 0, 8, 24, 0, 0, 0xC200);
    expect_reason(&s, 0, "cancel of the group 1 buy");
    report(0x23, 0, 0, 0, 0xC200);
    next(20);
    level_is(24, 6, 0, 0, 0, 0, "cancelled report frees the level");
    s = order(1, 1, 8, 24, 100, 10, 0xC206);
    expect_reason(&s, 0, "sell at 100 once the older buy closed");
    level_is(24, 6, 2, 1, 100, 1, "freed slot taken in group 2");

    /* Previous group cleared */
    s = order(1, 0, 3, 25, 100, 10, 0xC207);
    expect_reason(&s, 0, "group 1 buy on 25");
    s = order(1, 1, 8, 25, 100, 10, 0xC208);
    expect_reason(&s, SELF_TRADE, "previous group still checked");
    set_groups(8, 2, 0);
    s = order(1, 1, 8, 25, 100, 10, 0xC209);
    expect_reason(&s, 0, "previous group cleared");
    level_is(25, 4, 2, 1, 100, 1, "group 2 sell beside the group 1 buy");

    /* Out of every group */
    printf("self-trade: account taken out of its group\n");
    set_groups(10, 1, 0);
    s = order(1, 0, 10, 26, 100, 10, 0xC210);
    expect_reason(&s, 0, "buy at 100 in group 1");
    set_groups(10, 0, 1);
    s = order(1, 1, 10, 26, 100, 10, 0xC211);
    expect_reason(&s, SELF_TRADE, "previous group checked with no group");
    s = order(1, 1, 10, 26, 101, 10, 0xC212);
    expect_reason(&s, 0, "sell at 101 with no group");
    check(free_slots(26) == 7, "no level made with no group");
    s = order(1, 0, 3, 26, 101, 10, 0xC213);
    expect_reason(&s, 0, "group 1 buy at the ungrouped sell");
    level_is(26, 4, 1, 0, 101, 1, "buy at 101 in bank 2");
    set_groups(10, 0, 0);
    s = order(1, 1, 10, 26, 50, 10, 0xC214);
    expect_reason(&s, 0, "account without groups is never checked");

    /* Into a group, then a replace and its replaced report */
    printf("self-trade: account moved into a group\n");
    set_groups(11, 0, 0);
    s = order(1, 0, 11, 27, 100, 10, 0xC220);
    expect_reason(&s, 0, "buy without a group");
    check(free_slots(27) == 8, "no level");
    set_groups(11, 1, 0);
    s = order(3, 0, 11, 27, 102, 10, 0xC220);
    expect_reason(&s, 0, "replace in group 1");
    level_is(27, 6, 1, 0, 102, 1, "pending term claims a slot");
    report(0x24, 0, 0, 0, 0xC220);
    next(20);
    level_is(27, 6, 1, 0, 102, 1, "replaced report removes nothing for the old term");
    s = order(1, 1, 3, 27, 102, 10, 0xC221);
    expect_reason(&s, SELF_TRADE, "new live term blocks");
    report(0x22, 0, 102, 10, 0xC220);
    next(20);
    level_is(27, 6, 0, 0, 0, 0, "full fill frees it");
    s = order(1, 1, 3, 27, 102, 10, 0xC222);
    expect_reason(&s, 0, "level gone");
    level_is(27, 6, 1, 1, 102, 1, "slot taken by the sell");
    stp_counters_are("REJECT_29 and REJECT_30 after the moves");
}

/* Interface specification, Self-trade prevention, References (review findings S2 and S3) */
static void test_stp_reports(void)
{
    sent_t s, g[2];
    long long a;

    printf("self-trade: replace at an unchanged price\n");
    stp_setup(0);
    s = order(1, 0, 3, 20, 100, 10, 0xC300);
    expect_reason(&s, 0, "buy at 100");
    next(8);
    s = order(3, 0, 3, 20, 100, 20, 0xC300);
    expect_reason(&s, 0, "replace at an unchanged price");
    level_is(20, 6, 1, 0, 100, 2, "replace joins its own level");
    report(0x22, 0, 100, 10, 0xC300);
    next(12);
    level_is(20, 6, 0, 0, 0, 0, "full fill removes both references");
    report(0x24, 0, 0, 0, 0xC300);
    next(20);
    level_is(20, 6, 0, 0, 0, 0, "late replaced report is unknown");
    s = order(1, 1, 4, 20, 100, 10, 0xC301);
    expect_reason(&s, 0, "sell at the freed price");
    level_is(20, 6, 1, 1, 100, 1, "slot claimed again");

    s = order(1, 0, 3, 21, 100, 10, 0xC302);
    expect_reason(&s, 0, "buy at 100 on 21");
    next(8);
    s = order(3, 0, 3, 21, 100, 5, 0xC302);
    expect_reason(&s, 0, "replace at an unchanged price on 21");
    s = order(2, 0, 3, 21, 0, 0, 0xC302);
    expect_reason(&s, 0, "cancel with the replace pending");
    report(0x23, 0, 0, 0, 0xC302);
    next(12);
    check(free_slots(21) == 8, "cancelled report removes both references");

    /* Replace reject, then a replace to another price and its replaced report */
    printf("self-trade: replace reports\n");
    s = order(1, 0, 3, 22, 100, 10, 0xC303);
    expect_reason(&s, 0, "buy at 100 on 22");
    next(8);
    s = order(3, 0, 3, 22, 100, 20, 0xC303);
    expect_reason(&s, 0, "replace at 100");
    report(0x25, 3, 0, 0, 0xC303);
    next(12);
    level_is(22, 6, 1, 0, 100, 1, "replace reject removes the pending reference");
    next(8);
    s = order(3, 0, 3, 22, 98, 10, 0xC303);
    expect_reason(&s, 0, "replace to 98");
    level_is(22, 4, 1, 0, 98, 1, "pending term in bank 2");
    report(0x24, 0, 0, 0, 0xC303);
    next(12);
    level_is(22, 6, 0, 0, 0, 0, "replaced report removes the old live term");
    level_is(22, 4, 1, 0, 98, 1, "pending term now live");
    next(8);
    s = order(1, 1, 4, 22, 100, 10, 0xC304);
    expect_reason(&s, 0, "old price free");
    level_is(22, 6, 1, 1, 100, 1, "sell at 100 in bank 3");
    s = order(1, 1, 4, 22, 98, 10, 0xC305);
    expect_reason(&s, SELF_TRADE, "new price blocks");

    /* Cancel reject, partial fill and a dropped report */
    printf("self-trade: reports that remove nothing\n");
    s = order(1, 0, 3, 23, 100, 10, 0xC306);
    expect_reason(&s, 0, "buy at 100 on 23");
    s = order(2, 0, 3, 23, 0, 0, 0xC306);
    expect_reason(&s, 0, "cancel");
    report(0x25, 2, 0, 0, 0xC306);
    next(20);
    level_is(23, 6, 1, 0, 100, 1, "cancel reject removes nothing");
    s = order(1, 1, 4, 23, 100, 10, 0xC307);
    expect_reason(&s, SELF_TRADE, "order still live after a cancel reject");
    report(0x21, 0, 100, 4, 0xC306);
    report(0x25, 1, 0, 0, 0xC306);
    next(20);
    level_is(23, 6, 1, 0, 100, 1, "partial fill and a dropped report remove nothing");
    s = order(1, 1, 4, 23, 100, 10, 0xC308);
    expect_reason(&s, SELF_TRADE, "still blocked");
    report(0x22, 0, 100, 6, 0xC306);
    next(20);
    level_is(23, 6, 0, 0, 0, 0, "full fill removes the live reference");

    s = order(1, 0, 3, 24, 100, 10, 0xC309);
    expect_reason(&s, 0, "buy at 100 on 24");
    next(8);
    s = order(3, 0, 3, 24, 101, 10, 0xC309);
    expect_reason(&s, 0, "replace to 101 while pending new");
    check(free_slots(24) == 6, "two levels on 24");
    report(0x25, 1, 0, 0, 0xC309);
    next(12);
    check(free_slots(24) == 8, "reject of the new order removes both references");

    /* A fill that completes one leg */
    printf("self-trade: group reports\n");
    a = legs_on(g, 3, 0, 25, 100, 1, 25, 110, 0xC310);
    expect_pair(g, a, 0, "buy at 100 and sell at 110");
    level_is(25, 0, 1, 0, 100, 1, "leg 0 level");
    level_is(25, 2, 1, 1, 110, 1, "leg 1 level");
    report_leg(0x22, 0, 0, 100, 1, 0xC310);
    next(20);
    level_is(25, 0, 0, 0, 0, 0, "fill completing leg 0 removes its level");
    level_is(25, 2, 1, 1, 110, 1, "leg 1 keeps its level");
    s = order(1, 0, 4, 25, 110, 10, 0xC311);
    expect_reason(&s, SELF_TRADE, "buy at the resting leg's level");
    s = order(1, 1, 4, 25, 100, 10, 0xC312);
    expect_reason(&s, 0, "sell at the done leg's price");
    level_is(25, 6, 1, 1, 100, 1, "sell in bank 3");
    report_leg(0x21, 0, 1, 110, 1, 0xC310);
    report_leg(0x22, 0, 0, 100, 1, 0xC310);
    report_leg(0x25, 2, 0, 0, 0, 0xC310);
    next(20);
    level_is(25, 2, 1, 1, 110, 1, "partial fill, a fill of a done leg and a cancel reject remove nothing");
    s = order(2, 0, 3, 25, 0, 0, 0xC310);
    expect_reason(&s, 0, "cancel of the group");
    report_leg(0x23, 0, 0, 0, 0, 0xC310);
    next(20);
    level_is(25, 2, 0, 0, 0, 0, "cancelled report removes the resting leg");
    level_is(25, 6, 1, 1, 100, 1, "single order untouched");

    a = legs_on(g, 3, 0, 26, 100, 1, 26, 110, 0xC313);
    expect_pair(g, a, 0, "second pair");
    report_leg(0x22, 0, 1, 110, 1, 0xC313);
    report_leg(0x22, 0, 0, 100, 1, 0xC313);
    next(20);
    check(free_slots(26) == 8 && !mrg_model_is_open(0xC313), "fill of the last leg closes the group");
    a = legs_on(g, 3, 0, 27, 100, 1, 27, 110, 0xC314);
    expect_pair(g, a, 0, "third pair");
    report_leg(0x25, 1, 0, 0, 0, 0xC314);
    next(20);
    check(free_slots(27) == 8, "reject of the new group removes every leg");
    stp_counters_are("REJECT_29 and REJECT_30 after the reports");
}

/* Interface specification, Self-trade prevention, Level table (review finding S1) */
static void test_stp_slots(void)
{
    sent_t s, g[4];
    long long a;

    printf("self-trade: eight levels\n");
    stp_setup(0);
    static const int taken[8] = {6, 4, 2, 0, 7, 5, 3, 1};
    for (int i = 0; i < 8; i++) {
        s = order(1, 0, 3, 20, 60 + (uint32_t)i, 1, 0xC400 + (uint64_t)i);
        expect_reason(&s, 0, "eight buys at 60 to 67");
        level_is(20, taken[i], 1, 0, 60 + (uint32_t)i, 1, "bank with the most free slots, highest on ties");
    }
    s = order(1, 0, 3, 20, 68, 1, 0xC408);
    expect_reason(&s, STP_LEVELS, "ninth level");
    s = order(1, 0, 4, 20, 63, 1, 0xC409);
    expect_reason(&s, 0, "joining a live level needs no free slot");
    level_is(20, 0, 1, 0, 63, 2, "buy at 63 joined");
    s = order(1, 0, 5, 20, 60, 1, 0xC40A);
    expect_reason(&s, STP_LEVELS, "every group shares the slots");
    s = order(1, 1, 3, 20, 66, 1, 0xC40B);
    expect_reason(&s, SELF_TRADE, "SELF_TRADE before STP_LEVELS");
    s = order(1, 0, 6, 20, 68, 1, 0xC40C);
    expect_reason(&s, 0, "group 0 needs no slot");
    set_groups(7, 0, 1);
    s = order(1, 0, 7, 20, 68, 1, 0xC40D);
    expect_reason(&s, 0, "previous group alone needs no slot");
    s = order(1, 1, 7, 20, 67, 1, 0xC40E);
    expect_reason(&s, SELF_TRADE, "previous group alone is still checked");

    /* On a full row a leg joins in its own bank only */
    a = legs_on(g, 3, 0, 20, 67, 0, 20, 62, 0xC40F);
    expect_pair(g, a, 0, "legs joining levels of their own banks");
    level_is(20, 1, 1, 0, 67, 2, "leg 0 joined 67 in bank 0");
    level_is(20, 2, 1, 0, 62, 2, "leg 1 joined 62 in bank 1");
    a = legs_on(g, 3, 0, 20, 62, 0, 20, 66, 0xC410);
    expect_pair(g, a, STP_LEVELS, "level of bank 1 not joined by leg 0");

    /* Read the row back */
    static const uint32_t price[8] = {63, 67, 62, 66, 61, 65, 60, 64};
    static const int live[8] = {2, 2, 2, 1, 1, 1, 1, 1};
    reg(0x0600, 20);
    next(20);
    stp_read();
    next(20);
    for (int k = 0; k < 8; k++)
        snap_is(k, price[k], level_word(1, 0, live[k]), "full row read back");

    /* S1: a pair between a buy at 50 and a sell at 52 */
    printf("self-trade: groups after single orders\n");
    s = order(1, 0, 3, 21, 50, 1, 0xC420);
    expect_reason(&s, 0, "buy at 50");
    s = order(1, 1, 3, 21, 52, 1, 0xC421);
    expect_reason(&s, 0, "sell at 52");
    a = legs_on(g, 3, 0, 21, 51, 1, 21, 53, 0xC422);
    expect_pair(g, a, 0, "pair buying at 51 and selling at 53");
    level_is(21, 0, 1, 0, 51, 1, "leg 0 in bank 0");
    level_is(21, 2, 1, 1, 53, 1, "leg 1 in bank 1");

    for (int i = 0; i < 6; i++) {
        s = order(1, 0, 3, 22, 60 + (uint32_t)i, 1, 0xC430 + (uint64_t)i);
        expect_reason(&s, 0, "six levels on 22");
    }
    a = legs_on(g, 3, 0, 22, 70, 0, 22, 71, 0xC436);
    expect_pair(g, a, 0, "both legs still find room after six levels");
    level_is(22, 1, 1, 0, 70, 1, "leg 0 in bank 0 slot 1");
    level_is(22, 3, 1, 0, 71, 1, "leg 1 in bank 1 slot 1");
    check(free_slots(22) == 0, "row 22 full");

    /* A leg whose bank is full while others have room */
    for (int i = 0; i < 4; i++) {
        s = order(1, 0, 3, 23, 60 + (uint32_t)i, 1, 0xC440 + (uint64_t)i);
        expect_reason(&s, 0, "four levels on 23");
    }
    a = legs_on(g, 3, 0, 23, 70, 0, 24, 71, 0xC444);
    expect_pair(g, a, 0, "leg 0 fills bank 0 of 23");
    a = legs_on(g, 3, 0, 23, 72, 0, 24, 73, 0xC445);
    expect_pair(g, a, STP_LEVELS, "bank 0 full, three slots free");
    check(free_slots(23) == 3 && free_slots(24) == 7, "rejected pair took nothing");
    s = order(1, 0, 3, 23, 72, 1, 0xC446);
    expect_reason(&s, 0, "a single order takes another bank");
    level_is(23, 7, 1, 0, 72, 1, "buy at 72 in bank 3");
    a = legs_on(g, 3, 0, 24, 74, 0, 23, 75, 0xC447);
    expect_pair(g, a, 0, "leg 1 takes the last slot of bank 1");
    level_is(23, 3, 1, 0, 75, 1, "leg 1 in bank 1 slot 1");

    /* Bank 3 of 23 is full and bank 2 has one slot */
    static const int fourth[2][4] = {{76, 77, 78, 79}, {76, 77, 78, 60}};
    for (int round = 0; round < 2; round++) {
        for (int i = 0; i < 4; i++) {
            g[i] = leg(i, 4, 0, 3, i < 2 ? 25 : 23, (uint32_t)fourth[round][i], 1, 0xC448 + (uint64_t)round);
            a = now;
            next(4);
        }
        for (int i = 0; i < 4; i++)
            expect_leg(0, &g[i], a, i, round ? 0 : STP_LEVELS,
                       round ? "leg 3 joins the level at 60 in bank 3" : "leg 3 finds bank 3 full");
    }
    level_is(23, 5, 1, 0, 78, 1, "leg 2 in bank 2 slot 1");
    level_is(23, 6, 1, 0, 60, 2, "leg 3 joined slot 6");
    check(free_slots(23) == 0, "row 23 full");
    stp_counters_are("REJECT_29 and REJECT_30 after the slot cases");
}

/* Interface specification, Visibility and Self-trade prevention, Staged read */
static void test_stp_visibility(void)
{
    sent_t s, t, g[2];
    long long a, ar, w;

    printf("self-trade: report removals at R + 15 and R + 16\n");
    stp_setup(0);
    s = order(1, 0, 3, 20, 100, 10, 0xC500);
    expect_reason(&s, 0, "buy at 100 on 20");
    next(12);
    ar = now;
    report(0x22, 0, 100, 10, 0xC500);
    now = ar + 15;
    check(mrg_model_stp_live(20, 6) == 0, "count drops at the report's commit");
    s = order(1, 1, 4, 20, 100, 10, 0xC501);
    expect_reason(&s, SELF_TRADE, "removal not seen at I = R + 15");
    next(20);
    s = order(1, 0, 3, 21, 100, 10, 0xC502);
    expect_reason(&s, 0, "buy at 100 on 21");
    next(12);
    ar = now;
    report(0x22, 0, 100, 10, 0xC502);
    now = ar + 16;
    s = order(1, 1, 4, 21, 100, 10, 0xC503);
    expect_reason(&s, 0, "removal seen at I = R + 16");

    for (int i = 0; i < 2; i++) {
        next(20);
        s = order(1, 0, 3, 22 + i, 100, 10, 0xC504 + (uint64_t)i);
        expect_reason(&s, 0, "buy at 100");
        next(12);
        ar = now;
        report(0x23, 0, 0, 0, 0xC504 + (uint64_t)i);
        now = ar + 11 + i;
        g[0] = leg(0, 2, 1, 4, 27, 100, 1, 0xC506 + (uint64_t)i);
        now = ar + 15 + i;
        g[1] = leg(1, 2, 1, 4, 22 + i, 100, 1, 0xC506 + (uint64_t)i);
        a = now;
        next(4);
        expect_pair(g, a, i ? 0 : SELF_TRADE, i ? "group at I = R + 16" : "group at I = R + 15");
    }

    /* Groups in force for I >= W + 3 */
    printf("self-trade: account commit at I = W + 2 and W + 3\n");
    s = order(1, 0, 3, 25, 100, 10, 0xC510);
    expect_reason(&s, 0, "buy at 100 on 25");
    set_groups(12, 0, 0);
    set_groups(13, 0, 0);
    reg(0x0200, 12);
    reg(0x0234, 1);
    w = now;
    mrg_model_write(w, 0x0230, 1);
    s = order(1, 1, 12, 25, 100, 10, 0xC511);
    expect_reason(&s, 0, "groups not in force at I = W + 2");
    reg(0x0200, 13);
    w = now;
    mrg_model_write(w, 0x0230, 1);
    now = w + 1;
    s = order(1, 1, 13, 25, 100, 10, 0xC512);
    expect_reason(&s, SELF_TRADE, "groups in force at I = W + 3");
    check(free_slots(25) == 7, "order at W + 2 made no level");

    /* Order commits at W - 4 and W - 3 */
    printf("self-trade: staged read\n");
    reg(0x0600, 26);
    next(20);
    a = now;
    s = order(1, 0, 3, 26, 100, 10, 0xC520);
    next(a + 11 + 3 - now);
    stp_read();
    next(20);
    snap_is(6, 0, 0, "commit in W - 3 not counted");
    stp_read();
    next(20);
    snap_is(6, 100, level_word(1, 0, 1), "commit counted later");
    a = now;
    t = order(1, 0, 4, 26, 100, 10, 0xC521);
    next(a + 11 + 4 - now);
    stp_read();
    next(20);
    snap_is(6, 100, level_word(1, 0, 2), "commit in W - 4 counted");
    expect_reason(&s, 0, "first buy accepted");
    expect_reason(&t, 0, "second buy accepted");

    /* Reports at W - 20 and W - 21 */
    ar = now;
    report(0x22, 0, 100, 10, 0xC520);
    next(ar + 2 + 20 - now);
    stp_read();
    next(20);
    snap_is(6, 100, level_word(1, 0, 2), "report in W - 20 not counted");
    ar = now;
    report(0x22, 0, 100, 10, 0xC521);
    next(ar + 2 + 21 - now);
    stp_read();
    next(20);
    snap_is(6, 0, 0, "report in W - 21 counted, free slot reads zero");
    snap_is(0, 0, 0, "unused slot reads zero");

    /* A slot claimed after W reads its earlier level */
    s = order(1, 0, 3, 26, 100, 10, 0xC522);
    expect_reason(&s, 0, "buy at 100 claims slot 6");
    next(12);
    ar = now;
    report(0x22, 0, 100, 10, 0xC522);
    now = ar + 16;
    t = send(1, 1, 0, 4, 26, 120, 10, 0xC523, 4, 1, 0, 0);
    next(ar + 22 - now);
    stp_read();
    next(20);
    snap_is(6, 100, level_word(1, 0, 1), "fill at W - 20 and a claim at W + 5 not counted");
    expect_reason(&t, 0, "sell at 120 takes the freed slot");
    level_is(26, 6, 1, 1, 120, 1, "slot 6 holds the sell");
    stp_read();
    next(20);
    snap_is(6, 120, level_word(1, 1, 1), "later read shows the sell");

    /* Index at the count, then reset */
    reg(0x0600, 2048);
    stp_read();
    next(20);
    snap_is(6, 0, 0, "STP_INDEX 2048 reads zero");
    reg(0x0600, 26);
    stp_read();
    next(20);
    snap_is(6, 120, level_word(1, 1, 1), "STP_INDEX 26 again");
    stp_counters_are("REJECT_29 and REJECT_30 after the visibility cases");
    mrg_model_init(0);
    check(mrg_model_stp_snapshot(6, 0) == 0 && mrg_model_stp_snapshot(6, 1) == 0 && mrg_model_stp_live(26, 6) == 0 &&
              mrg_model_stp_tag(26, 6, 2) == 0,
          "reset clears the levels and the snapshot");
}

/* Interface specification, Self-trade prevention, Groups (widths) and Serial order and commit */
static void test_stp_builds(void)
{
    sent_t s, lanes[4];

    printf("self-trade: group widths of the small build\n");
    stp_setup(0);
    s = order(1, 0, 3, 20, 100, 10, 0xC600);
    expect_reason(&s, 0, "group 1 buy at 100");
    set_groups(14, 17, 0);
    s = order(1, 1, 14, 20, 100, 10, 0xC601);
    expect_reason(&s, SELF_TRADE, "group 17 is group 1");
    set_groups(15, 16, 0);
    s = order(1, 1, 15, 20, 100, 10, 0xC602);
    expect_reason(&s, 0, "group 16 is no group");
    check(free_slots(20) == 7, "group 16 made no level");
    set_stp(16, 0x5142);
    s = order(1, 1, 16, 20, 100, 10, 0xC603);
    expect_reason(&s, SELF_TRADE, "bits 5:0 and 13:8 only, previous group 17 is 1");
    s = order(1, 1, 16, 20, 101, 10, 0xC604);
    expect_reason(&s, 0, "sell at 101 in group 2");
    level_is(20, 4, 2, 1, 101, 1, "group 2 level");
    stp_counters_are("REJECT_29 in the small build");

    printf("self-trade: large build, four lanes in one cycle\n");
    mrg_model_init(1);
    now = 1000;
    set_class(0, 4, 0x300, 0, 50);
    set_listing(16000, 0x01, 1, 4000);
    quote_all(16000, 16000);
    set_groups(1000, 33, 0);
    set_groups(1001, 33, 0);
    set_groups(1002, 1, 0);
    set_groups(1003, 1, 0);
    mark_counters();
    static const int sides[4] = {0, 1, 1, 0};
    static const int reasons[4] = {0, SELF_TRADE, 0, SELF_TRADE};
    for (int lane = 0; lane < 4; lane++)
        lanes[lane] = send_on(lane, single_beat0(1, sides[lane], 1000 + lane, 16000), 100, 10, 0xC700 + (uint64_t)lane,
                              4, 1, 0, 0);
    next(30);
    int lanes_ok = 1;
    for (int lane = 0; lane < 4; lane++) {
        svBitVecVal words[8];
        long long arrival = 0;
        int stream = reasons[lane] ? 1 : 0;
        int ok = mrg_model_expect(lane, stream, words, &arrival) && arrival == lanes[lane].arrival &&
                 (!reasons[lane] || (int)((words[0] >> 24) & 0xFF) == reasons[lane]);
        if (!ok)
            printf("  lane %d: no outcome on stream %d with reason %d\n", lane, stream, reasons[lane]);
        lanes_ok &= ok;
    }
    check(lanes_ok, "each lane sees the commit of the lane before it");
    check(delta(32 + SELF_TRADE) == 2 && mrg_model_pending() == 0, "REJECT_29 counts both lanes");
    level_is(16000, 6, 33, 0, 100, 1, "group 33 buy in bank 3");
    level_is(16000, 4, 1, 1, 100, 1, "group 1 sell in bank 2");
    reg(0x0600, 16000);
    stp_read();
    next(20);
    snap_is(6, 100, level_word(33, 0, 1), "group 33 read back");
    snap_is(4, 100, level_word(1, 1, 1), "sell read back");
}

/* Series with auctions for the double-precision check, one row per trade and per status */
static uint64_t series_seed = 0x5EED0A0C7105ULL;

static uint32_t series_draw(uint32_t range)
{
    series_seed = series_seed * 6364136223846793005ULL + 1442695040888963407ULL;
    return (uint32_t)((series_seed >> 33) % range);
}

static FILE *series_file;
static long long series_trades, series_statuses;

static void series_trade(int instrument, uint32_t price)
{
    trade(instrument, price);
    int64_t var = variance(&model.vol[instrument]);
    uint32_t k = effective_k(model.cls[model.instrument_md[instrument].cls].k);
    fprintf(series_file, "%d,%u,%u,%lld,0\n", instrument, k, price, (long long)(var < 0 ? 0 : var));
    series_trades++;
}

static void series_status(int instrument, int state, int extension)
{
    status(instrument, state, extension, 1000, 900, 1100);
    fprintf(series_file, "%d,0,0,0,%d\n", instrument, state);
    series_statuses++;
}

static int write_vol_series(const char *path)
{
    enum { INSTRUMENTS = 14, STEPS = 60000 };
    uint32_t price[INSTRUMENTS];
    int late[INSTRUMENTS], phase[INSTRUMENTS];

    series_file = fopen(path, "w");
    if (!series_file) {
        printf("cannot open %s\n", path);
        return 1;
    }
    fprintf(series_file, "instrument,k,price,variance,status\n");

    /* Classes with K from 4 to 10, two instruments each */
    printf("vol series: setup\n");
    mrg_model_init(0);
    now = 100;
    for (int c = 0; c < 7; c++)
        set_class(c, 4 + c, 0x300, 0, 1000);
    for (int i = 0; i < INSTRUMENTS; i++) {
        set_instrument(i, 0x01 | ((i % 7) << 4), 1, 1000, 1000000);
        price[i] = 5000 + 1000 * (uint32_t)i;
        phase[i] = late[i] = 0;
    }
    next(3000);

    /* Phase 0 trades continuously, 1 is an auction or a halt with late prints */
    printf("vol series: %d steps on %d instruments\n", STEPS, INSTRUMENTS);
    for (int step = 0; step < STEPS; step++) {
        int i = (int)series_draw(INSTRUMENTS);
        if (phase[i] == 0) {
            if (step > STEPS / 10 && series_draw(300) == 0) {
                series_status(i, series_draw(4) ? 3 : 4, 0);
                phase[i] = 1;
                late[i] = (int)series_draw(6);
            } else {
                price[i] += series_draw(13) - 6;
                series_trade(i, price[i]);
            }
        } else if (phase[i] == 1 && late[i] > 0) {
            /* Late prints far from the last price, and now and then an extension */
            late[i]--;
            if (series_draw(4) == 0)
                series_status(i, 3, 1 + (int)series_draw(7));
            else
                series_trade(i, price[i] + series_draw(601) - 300);
        } else if (phase[i] == 1) {
            /* The reopening print 100 to 300 ticks away, before or after the state changes */
            price[i] += (series_draw(2) ? 1 : -1) * (int)(100 + series_draw(201));
            int state = series_draw(5) ? 2 : 1;
            if (series_draw(2)) {
                series_trade(i, price[i]);
                series_status(i, state, 0);
            } else {
                series_status(i, state, 0);
                series_trade(i, price[i]);
            }
            phase[i] = 0;
        }
        if (step % 20000 == 0)
            printf("vol series: step %d, %lld trades and %lld statuses\n", step, series_trades, series_statuses);
    }
    fclose(series_file);
    printf("vol series: %lld trades and %lld statuses written to %s\n", series_trades, series_statuses, path);
    return 0;
}

/* Level counts against the references of every open entry, tick size 1 so that unit notionals are prices */
static int stp_refs_agree(int first, int last, int quiet)
{
    static int refs[16][STP_SLOTS];
    int ok = 1;

    memset(refs, 0, sizeof(refs));
    for (size_t i = 0; i < (size_t)16 * model.cfg.sets; i++) {
        const entry_t *e = &model.table[i];
        if (!e->used)
            continue;
        if (e->group) {
            const leg_record_t *g = &model.legs[e->record];
            for (int j = 0; j < g->n; j++) {
                if (!g->stp_held[j] || g->done[j])
                    continue;
                const stp_tag_t *t = &stp_row(g->instrument[j])[g->stp_slot[j]].tag;
                ok &= g->stp_slot[j] / 2 == j && t->sell == g->sell[j] && t->price == g->unit[j];
                refs[g->instrument[j] - first][g->stp_slot[j]]++;
            }
            continue;
        }
        if (e->live_held) {
            const stp_tag_t *t = &stp_row(e->instrument)[e->live_slot].tag;
            ok &= t->sell == e->sell && t->price == e->ul;
            refs[e->instrument - first][e->live_slot]++;
        }
        if (e->replace_pending && e->pending_held) {
            const stp_tag_t *t = &stp_row(e->instrument)[e->pending_slot].tag;
            ok &= t->sell == e->sell && t->price == e->up;
            refs[e->instrument - first][e->pending_slot]++;
        }
    }
    for (int i = first; i <= last; i++)
        for (int k = 0; k < STP_SLOTS; k++) {
            const stp_level_t *level = &stp_row(i)[k];
            int same = level->live == refs[i - first][k] && (!quiet || level->seen == level->live);
            if (!same)
                printf("  instrument %d slot %d: count %d seen %d, %d references\n", i, k, level->live, level->seen,
                       refs[i - first][k]);
            ok &= same;
        }
    return ok;
}

static void drain_outputs(void)
{
    svBitVecVal words[8];
    long long arrival;
    for (int stream = 0; stream < 2; stream++)
        while (mrg_model_expect(0, stream, words, &arrival))
            ;
}

/* Interface specification, Self-trade prevention, References and Level table */
static void test_stp_random(void)
{
    enum { STEPS = 6000, IDS = 48 };
    static const int types[6] = {0x20, 0x21, 0x22, 0x23, 0x24, 0x25};
    sent_t g[2];
    int agree = 1, rejected[2] = {0, 0};

    printf("self-trade: random traffic on three instruments\n");
    stp_setup(0);
    for (int step = 0; step < STEPS; step++) {
        int kind = (int)series_draw(20);
        int account = 3 + (int)series_draw(4);
        int instrument = 20 + (int)series_draw(3);
        uint32_t price = 96 + series_draw(9);
        uint64_t id = 0xD000 + series_draw(IDS);

        if (kind < 6) {
            order(1, (int)series_draw(2), account, instrument, price, 1 + series_draw(5), id);
        } else if (kind < 9) {
            entry_t *e = lookup(id);
            if (e && !e->group)
                order(3, e->sell, e->account, e->instrument, price, 1 + series_draw(5), id);
        } else if (kind < 10) {
            order(2, 0, account, instrument, 0, 0, id);
        } else if (kind < 12) {
            legs_on(g, account, (int)series_draw(2), instrument, price, (int)series_draw(2), 20 + (int)series_draw(3),
                    96 + series_draw(9), id);
        } else if (kind < 19) {
            int type = types[series_draw(6)];
            uint32_t request = 1 + series_draw(3);
            report_leg(type, (int)request, (int)series_draw(2), price, 1 + series_draw(4), id);
        } else {
            int group = (int)series_draw(3);
            set_groups(4, group, (int)series_draw(3));
        }

        /* Tally the self-trade rejects before dropping the outputs */
        for (int k = 0; k < 2; k++)
            rejected[k] = (int)delta(32 + SELF_TRADE + k);
        drain_outputs();
        for (int i = 20; i <= 22; i++)
            for (int k = 0; k < STP_SLOTS; k++)
                agree &= stp_row(i)[k].live >= 0 && stp_row(i)[k].seen >= stp_row(i)[k].live;
        if (step % 2000 == 0)
            printf("self-trade random: step %d, %d SELF_TRADE and %d STP_LEVELS so far\n", step, rejected[0],
                   rejected[1]);
    }
    check(agree, "counts never negative and never above what orders see");

    /* Let every report land and be seen, then issue one more unit */
    next(40);
    order(2, 0, 3, 20, 0, 0, 0xDFFF);
    drain_outputs();
    check(stp_refs_agree(20, 22, 1), "every reference held by exactly one slot of its tag");
    check(rejected[0] > 100 && rejected[1] > 0, "random traffic reached both reasons");
    check(mrg_model_pending() == 0, "no output left");
}

int main(int argc, char **argv)
{
    sent_t s, t, u;
    int valid = 0;
    uint32_t low = 0, high = 0;
    long long cycle;

    if (argc == 3 && strcmp(argv[1], "--vol-csv") == 0)
        return write_vol_series(argv[2]);
    if (argc != 1) {
        printf("usage: %s [--vol-csv FILE]\n", argv[0]);
        return 2;
    }

    test_sqrt();

    printf("setup\n");
    mrg_model_init(0);
    now = 100;
    set_class(0, 4, 0x300, 0, 50);
    set_class(1, 4, 0x300, 0, 50);
    set_class(2, 4, 0x100, 1, 1000);
    set_instrument(5, 0x01, 1, 1000, 50000);
    set_instrument(7, 0x03, 1, 1000, 50000);
    set_instrument(9, 0x11, 1, 1000, 1000000);
    set_instrument(10, 0x21, 1, 1000, 1000000);
    set_account(3, 10000, 10000, 20000, 20000, 0, 0);
    set_account(4, 10000, 10000, 20000, 20000, 1000, 0);
    set_account(5, 10000, 10000, 500, 300, 0, 0);
    set_account(6, 10000, 10000, 100000, 100000, 0, 0);
    set_account(8, 10000, 10000, 100000, 100000, 0, 0);
    set_account(9, 1000, 1000, 100000, 100000, 0, 0);
    set_account(10, 1000, 1000, 100000, 100000, 0, 0);
    set_account(11, 100000, 100000, 1000000, 1000000, 0, 0);
    set_session(1, 1000, 0);
    set_instrument(13, 0x01, 3, 1000, 1000000);
    set_account(13, 10000, 10000, 100000, 100000, 0, 0);
    md(0x31, 5, 100, 102);
    next(4);
    md(0x31, 13, 10, 10);
    md_applied += 2;
    next(40);

    printf("accept\n");
    s = order(1, 0, 3, 5, 100, 10, 0x1000);
    expect_reason(&s, 0, "new order accepted");
    check(mrg_model_is_open(0x1000), "new order open");
    check(mrg_model_open_buy(3) == 1000, "open buy reserved");

    printf("malformed and field\n");
    s = order_full(1, 0, 0, 3, 5, 100, 10, 0x1001, 3, 1, 0, 0);
    expect_reason(&s, 1, "three beats");
    s = order_full(1, 0, 0, 3, 5, 100, 10, 0x1001, 5, 1, 0, 0);
    expect_reason(&s, 1, "five beats");
    s = order_full(2, 0, 0, 3, 5, 100, 10, 0x1001, 4, 0, 0, 0);
    expect_reason(&s, 1, "partial tkeep");
    s = order(4, 0, 3, 5, 100, 10, 0x1001);
    expect_reason(&s, 2, "bad type");
    s = order(1, 0, 64, 5, 100, 10, 0x1001);
    expect_reason(&s, 2, "account out of range");
    s = order_full(1, 0, 16, 3, 5, 100, 10, 0x1001, 4, 1, 0, 0);
    expect_reason(&s, 2, "session out of range");
    s = order(1, 0, 3, 2048, 100, 10, 0x1001);
    expect_reason(&s, 2, "instrument out of range");
    s = order(3, 0, 3, 5, 0, 10, 0x1000);
    expect_reason(&s, 2, "replace price zero");
    s = order(1, 0, 3, 5, 100, 0, 0x1001);
    expect_reason(&s, 2, "new quantity zero");

    printf("kill\n");
    s = order_full(1, 0, 0, 3, 5, 100, 10, 0x1001, 4, 1, 0, 1);
    expect_reason(&s, 3, "kill_i");
    s = order_full(1, 0, 0, 3, 7, 100, 10, 0x1001, 4, 1, 0, 1);
    expect_reason(&s, 3, "kill before restricted");
    long long w = now;
    mrg_model_write(w, 0x0020, 1);
    now = w + 2;
    s = order(1, 0, 3, 5, 100, 1, 0x1002);
    expect_reason(&s, 0, "CTRL.KILL not yet at W + 2");
    w = now;
    mrg_model_write(w, 0x0020, 0);
    now = w + 2;
    s = order(1, 0, 3, 5, 100, 1, 0x1003);
    expect_reason(&s, 3, "CTRL.KILL still on at W + 2");
    w = now;
    mrg_model_write(w, 0x0020, 1);
    now = w + 3;
    s = order(1, 0, 3, 5, 100, 1, 0x1004);
    expect_reason(&s, 3, "CTRL.KILL on at W + 3");
    s = order(2, 0, 3, 5, 0, 0, 0x1002);
    expect_reason(&s, 0, "cancel passes kill");
    w = now;
    mrg_model_write(w, 0x0020, 0);
    now = w + 3;
    s = order(1, 0, 3, 5, 100, 1, 0x1005);
    expect_reason(&s, 0, "CTRL.KILL off at W + 3");

    printf("instrument, restricted, duplicate\n");
    s = order(1, 0, 3, 6, 100, 10, 0x1004);
    expect_reason(&s, 4, "instrument not valid");
    s = order(1, 0, 3, 7, 100, 10, 0x1004);
    expect_reason(&s, 5, "restricted");
    s = order(1, 0, 3, 5, 100, 10, 0x1000);
    expect_reason(&s, 6, "duplicate");

    printf("unknown, mismatch, pending\n");
    s = order(2, 0, 3, 5, 0, 0, 0x9999);
    expect_reason(&s, 7, "cancel unknown");
    s = order(3, 0, 3, 5, 100, 5, 0x9999);
    expect_reason(&s, 7, "replace unknown");
    s = order(3, 1, 3, 5, 100, 5, 0x1000);
    expect_reason(&s, 8, "replace side mismatch");
    s = order(3, 0, 4, 5, 100, 5, 0x1000);
    expect_reason(&s, 8, "replace account mismatch");
    s = order(1, 0, 3, 5, 100, 1, 0x2000);
    expect_reason(&s, 0, "new for pending");
    s = order(2, 0, 3, 5, 0, 0, 0x2000);
    expect_reason(&s, 0, "cancel accepted");
    s = order(2, 0, 3, 5, 0, 0, 0x2000);
    expect_reason(&s, 9, "second cancel pending");
    s = order(3, 0, 3, 5, 100, 1, 0x2000);
    expect_reason(&s, 9, "replace on cancel pending");

    printf("price band\n");
    s = order(1, 0, 3, 5, 152, 1, 0x3000);
    expect_reason(&s, 11, "above high");
    s = order(1, 0, 3, 5, 151, 1, 0x3001);
    expect_reason(&s, 0, "at high");
    s = order(1, 0, 3, 5, 50, 1, 0x3002);
    expect_reason(&s, 11, "below low");
    s = order(1, 0, 3, 5, 51, 1, 0x3003);
    expect_reason(&s, 0, "at low");

    printf("quantity and notional\n");
    s = order(1, 0, 3, 5, 100, 1001, 0x3004);
    expect_reason(&s, 12, "max quantity");
    s = order(1, 0, 3, 5, 100, 501, 0x3004);
    expect_reason(&s, 13, "max notional");
    s = order(1, 0, 3, 5, 100, 500, 0x3004);
    expect_reason(&s, 16, "notional at max, open buy over");

    printf("throttles\n");
    s = order_full(1, 0, 1, 3, 5, 100, 1, 0x3100, 4, 1, 0, 0);
    t = order_full(1, 0, 1, 3, 5, 100, 1, 0x3101, 4, 1, 999, 0);
    u = order_full(1, 0, 1, 3, 5, 100, 1, 0x3102, 4, 1, 1000, 0);
    expect_reason(&s, 0, "session first");
    expect_reason(&t, 14, "session early");
    expect_reason(&u, 0, "session at TAT");
    s = order_full(1, 0, 0, 4, 5, 100, 1, 0x3200, 4, 1, 5000, 0);
    t = order_full(1, 0, 0, 4, 5, 100, 1, 0x3201, 4, 1, 5500, 0);

    /* Hold the replace one cycle so it commits nine cycles after its target opened and is not BUSY */
    next(1);
    u = order_full(3, 0, 0, 4, 5, 100, 1, 0x3200, 4, 1, 6000, 0);
    expect_reason(&s, 0, "account first");
    expect_reason(&t, 15, "account early");
    expect_reason(&u, 0, "account replace at TAT");

    printf("exposure\n");
    /* account 3 holds 1000 + 100 + 100 + 100 + 151 + 51 + 100 + 100 = 1702 */
    check(mrg_model_open_buy(3) == 1702, "open buy sum");
    s = order(1, 0, 3, 5, 100, 83, 0x3300);
    expect_reason(&s, 16, "open buy over by 2");
    s = order(1, 0, 3, 5, 100, 82, 0x3301);
    expect_reason(&s, 0, "open buy just below");
    check(mrg_model_open_buy(3) == 9902, "open buy after fill-up");
    s = order(1, 1, 3, 5, 101, 99, 0x3302);
    expect_reason(&s, 0, "sell 9999");
    s = order(1, 1, 3, 5, 51, 1, 0x3303);
    expect_reason(&s, 17, "open sell over by 1");
    s = order(1, 0, 5, 5, 100, 6, 0x3400);
    expect_reason(&s, 18, "long");
    s = order(1, 0, 5, 5, 100, 5, 0x3401);
    expect_reason(&s, 0, "long at limit");
    s = order(1, 1, 5, 5, 100, 4, 0x3402);
    expect_reason(&s, 19, "short");
    s = order(1, 1, 5, 5, 100, 3, 0x3403);
    expect_reason(&s, 0, "short at limit");

    printf("report visibility at R + 16\n");
    s = order(1, 0, 9, 5, 100, 10, 0x9000);
    t = order(1, 0, 10, 5, 100, 10, 0x9100);
    expect_reason(&s, 0, "account 9 full");
    expect_reason(&t, 0, "account 10 full");
    long long x = now;
    report(0x23, 0, 0, 0, 0x9000);
    report(0x23, 0, 0, 0, 0x9100);
    reports_applied += 2;
    now = x + 15;
    s = order(1, 0, 9, 5, 100, 1, 0x9001);
    now = x + 20;
    t = order(1, 0, 10, 5, 100, 1, 0x9101);
    expect_reason(&s, 16, "release not seen at I = R + 15");
    expect_reason(&t, 0, "release seen at I = R + 16");
    check(!mrg_model_is_open(0x9000) && mrg_model_open_buy(9) == 0, "cancelled report closes");

    printf("busy\n");
    s = order(1, 0, 8, 5, 100, 10, 0x8000);
    expect_reason(&s, 0, "new for busy");
    x = now;
    report(0x20, 0, 0, 0, 0x8000);
    reports_applied++;
    now = x + 8;
    s = send(3, 0, 0, 8, 5, 100, 9, 0x8000, 4, 1, 0, 0);
    now = x + 9;
    t = send(3, 0, 0, 8, 5, 100, 9, 0x8000, 4, 1, 0, 0);
    next(4);
    expect_reason(&s, 10, "report at C - 8");
    expect_reason(&t, 0, "report at C - 9 is not busy");
    report(0x24, 0, 0, 0, 0x8000);
    reports_applied++;
    next(20);
    report_full(0x20, 0, 0, 0, 0x8000, 4);
    reports_unexpected++;
    s = order(3, 0, 8, 5, 100, 9, 0x8000);
    expect_reason(&s, 0, "unexpected report does not make busy");
    report_full(0x24, 0, 0, 0, 0x8000, 4);
    reports_applied++;
    s = order(3, 0, 8, 5, 100, 9, 0x8000);
    expect_reason(&s, 10, "report in the same commit cycle goes first");
    next(20);
    check(mrg_model_open_buy(8) == 900, "replaced to 9");

    printf("busy after opening\n");
    static const int open_gap[3] = {8, 9, 1};
    static const int open_reason[3] = {10, 0, 10};
    static const char *const open_name[3] = {"opened at C - 8", "opened at C - 9 is not busy", "opened at C - 1"};
    for (int i = 0; i < 3; i++) {
        uint64_t id = 0x8010 + (uint64_t)i;
        x = now;
        s = send(1, 0, 0, 8, 5, 100, 1, id, 4, 1, 0, 0);
        now = x + open_gap[i];
        t = send(3, 0, 0, 8, 5, 100, 1, id, 4, 1, 0, 0);
        next(4);
        expect_reason(&s, 0, "new for busy after opening");
        expect_reason(&t, open_reason[i], open_name[i]);
        check(lookup(id) && lookup(id)->replace_pending == !open_reason[i], open_name[i]);

        /* Close the order to leave account 8 as it was */
        report(0x23, 0, 0, 0, id);
        reports_applied++;
    }
    next(20);
    check(mrg_model_open_buy(8) == 900, "opened orders closed");

    printf("replace under a lowered limit\n");
    s = order(1, 0, 6, 5, 100, 50, 0x6000);
    expect_reason(&s, 0, "new 5000");
    set_account(6, 1000, 10000, 100000, 100000, 0, 0);
    next(3);
    s = order(3, 0, 6, 5, 100, 40, 0x6000);
    expect_reason(&s, 0, "replace down passes");
    check(mrg_model_open_buy(6) == 5000, "no reservation change");
    report(0x24, 0, 0, 0, 0x6000);
    reports_applied++;
    next(20);
    check(mrg_model_open_buy(6) == 4000, "replaced releases");
    s = order(3, 0, 6, 5, 101, 10, 0x6000);
    expect_reason(&s, 16, "replace up rejected");
    s = order(3, 0, 6, 5, 99, 30, 0x6000);
    expect_reason(&s, 0, "replace down again");
    report(0x25, 3, 0, 0, 0x6000);
    reports_applied++;
    next(20);
    s = order(1, 0, 6, 5, 100, 1, 0x6001);
    expect_reason(&s, 16, "new rejected");
    s = order(2, 0, 6, 5, 0, 0, 0x6000);
    expect_reason(&s, 0, "cancel passes");
    check(mrg_model_open_buy(6) == 4000, "rejected replace kept live terms");

    printf("fill racing a pending replace\n");
    set_account(8, 10000, 10000, 100000, 100000, 0, 0);
    next(3);
    s = order(1, 0, 8, 5, 100, 10, 0x8100);
    expect_reason(&s, 0, "second order");
    s = order(1, 0, 8, 5, 100, 1, 0x8200);
    expect_reason(&s, 0, "filler");

    /* Hold the replace one cycle so it commits nine cycles after its target opened and is not BUSY */
    next(1);
    s = order(3, 0, 8, 5, 120, 8, 0x8100);
    expect_reason(&s, 0, "replace up to 120 x 8");
    check(mrg_model_open_buy(8) == 900 + 1200 + 100, "replace reserves max terms");
    report(0x21, 0, 110, 3, 0x8100);
    reports_applied++;
    next(20);
    check(mrg_model_open_buy(8) == 900 + 840 + 100, "partial fill on both terms");
    check(mrg_model_position(8) == 330, "position after partial");
    report(0x24, 0, 0, 0, 0x8100);
    reports_applied++;
    next(20);
    check(mrg_model_open_buy(8) == 900 + 600 + 100, "replaced takes reduced pending");
    report(0x22, 0, 120, 5, 0x8100);
    reports_applied++;
    next(20);
    check(mrg_model_open_buy(8) == 1000 && mrg_model_position(8) == 930, "full fill closes");
    check(!mrg_model_is_open(0x8100), "filled order gone");
    report(0x22, 0, 120, 5, 0x8100);
    reports_unknown++;
    report(0x25, 2, 0, 0, 0x8200);
    reports_unexpected++;
    report_full(0x21, 0, 0, 5, 0x8200, 4);
    reports_malformed++;
    report_full(0x20, 0, 0, 0, 0x8200, 3);
    reports_malformed++;
    report(0x25, 4, 0, 0, 0x8200);
    reports_malformed++;
    next(20);

    printf("tick size\n");
    s = order(1, 0, 13, 13, 10, 10, 0xD000);
    expect_reason(&s, 0, "tick 3 order");
    check(mrg_model_open_buy(13) == 300, "notional uses tick");
    report(0x21, 0, 11, 4, 0xD000);
    reports_applied++;
    next(20);
    check(mrg_model_open_buy(13) == 180 && mrg_model_position(13) == 132, "fill moves position by q * p * t");

    printf("position in the long check\n");
    /* position 930 and open buy 1000 leave 1070 of max long */
    set_account(8, 200000, 10000, 3000, 100, 0, 0);
    next(3);
    s = order(1, 0, 8, 9, 1, 1, 0x8300);
    expect_reason(&s, 11, "instrument 9 has no band yet");
    s = order(1, 0, 8, 5, 100, 11, 0x8301);
    expect_reason(&s, 18, "long counts position");
    s = order(1, 0, 8, 5, 107, 10, 0x8302);
    expect_reason(&s, 0, "long just fits");
    s = order(1, 1, 8, 5, 100, 10, 0x8303);
    expect_reason(&s, 0, "short offset by position");
    s = order(1, 1, 8, 5, 100, 1, 0x8304);
    expect_reason(&s, 19, "short over by 70");

    printf("record visibility\n");
    w = now;
    mrg_model_write(w, 0x0100, 7);
    mrg_model_write(w + 1, 0x0104, 0x01);
    mrg_model_write(w + 2, 0x0118, 1);
    now = w + 4;
    s = send(1, 0, 0, 3, 7, 100, 1, 0x8400, 4, 1, 0, 0);
    now = w + 5;
    t = send(1, 0, 0, 3, 7, 100, 1, 0x8401, 4, 1, 0, 0);
    next(4);
    expect_reason(&s, 5, "instrument record not yet at A = W + 2");
    expect_reason(&t, 11, "instrument record at A = W + 3");
    reg(0x0200, 12);
    reg(0x0208, 1000);
    reg(0x0218, 1000);
    w = now;
    mrg_model_write(w, 0x0230, 1);
    now = w + 1;
    s = order(1, 0, 12, 5, 100, 1, 0x8500);
    expect_reason(&s, 0, "account record at I = W + 3");
    reg(0x0208, 0);
    w = now;
    mrg_model_write(w, 0x0230, 1);
    s = order(1, 0, 12, 5, 100, 1, 0x8501);
    expect_reason(&s, 0, "account record not yet at I = W + 2");
    s = order(1, 0, 12, 5, 100, 1, 0x8502);
    expect_reason(&s, 16, "account record later");
    reg(0x0100, 2048);
    reg(0x0104, 0x01);
    reg(0x0118, 1);
    next(3);
    s = order(1, 0, 3, 2047, 100, 1, 0x8600);
    expect_reason(&s, 4, "index at the count changes nothing");

    printf("table full\n");
    uint64_t ids[17];
    same_slot_ids(0x0123456789ABCDEFULL, ids, 17);
    int same = 1;
    for (int b = 0; b < 4; b++)
        for (int i = 1; i < 17; i++)
            same &= set_of(ids[i], b) == set_of(ids[0], b);
    check(same, "IDs share candidate sets");
    int placed_ok = 1;
    for (int i = 0; i < 16; i++) {
        s = order(1, 0, 11, 5, 100, 1, ids[i]);
        expect_reason(&s, 0, "fill a candidate slot");
        entry_t *e = lookup(ids[i]);
        size_t index = e ? (size_t)(e - model.table) : 0;
        int bank = (int)(index / (4 * (size_t)model.cfg.sets));
        int way = (int)(index % 4);
        placed_ok &= e && bank == i % 4 && way == i / 4;
    }
    check(placed_ok, "fullest-free bank, lowest bank on ties, lowest way");
    s = order(1, 0, 11, 5, 100, 1, ids[16]);
    expect_reason(&s, 20, "table full");
    s = order(1, 0, 11, 5, 100, 1, ids[3]);
    expect_reason(&s, 6, "duplicate wins over full");
    report(0x23, 0, 0, 0, ids[7]);
    reports_applied++;
    next(12);
    s = order(1, 0, 11, 5, 100, 1, ids[16]);
    expect_reason(&s, 0, "freed slot reused");
    check(lookup(ids[16]) == table_slot(3, set_of(ids[16], 3), 1), "reused the freed way");

    printf("warm-up, transition and band\n");
    next(2100);
    drain_bands();
    static const uint32_t prices9[] = {1000, 1003, 1002, 1010};
    static const uint32_t low9[] = {950, 953, 996, 999}, high9[] = {1050, 1053, 1008, 1021};
    for (int i = 0; i < 4; i++) {
        md(0x30, 9, prices9[i], 7);
        md_applied++;
        long long a = now;
        next(4);
        int found = last_band(9, &valid, &low, &high, &cycle);
        check(found && valid && low == low9[i] && high == high9[i] && cycle == a + 36, "warm-up band");
    }
    next(36);
    s = order(1, 0, 11, 9, 999, 1, 0x9900);
    expect_reason(&s, 0, "order inside warm-up band");
    s = order(1, 0, 11, 9, 998, 1, 0x9901);
    expect_reason(&s, 11, "order below warm-up band");

    static const uint32_t low10[] = {4000, 3994, 4992, 4987, 4989, 4985, 4988, 4985, 4989, 4987, 4992, 4991, 4997,
                                     4997, 4991, 4992, 4987, 4989, 4985, 4988, 4985, 4989, 4987, 4992, 4991, 4997,
                                     4997, 4991, 4992, 4987, 4989, 4985, 4988, 4997, 4989, 4992, 43996};
    static const uint32_t high10[] = {6000, 5994, 4998, 4993, 4995, 4991, 4994, 4991, 4995, 4993, 4998, 4997, 5003,
                                      5003, 4997, 4998, 4993, 4995, 4991, 4994, 4991, 4995, 4993, 4998, 4997, 5003,
                                      5003, 4997, 4998, 4993, 4995, 4991, 4994, 5005, 4997, 5000, 45996};
    static const int64_t var10[] = {-1, -1, 802816, 626228, 819200, 697300, 846506, 743631, 884736, 792904,
                                    933887, 850343, 993962, 917503, 1008451, 949543, 973824, 941541, 932067,
                                    926943, 900463, 920475, 886088, 928653, 891561, 954203, 917503, 967667,
                                    936479, 954908, 934688, 933051, 926656, 1274644, 1463440, 1410351,
                                    4122909125881LL};
    static const int weighted[] = {10, -8, 3, 40000};
    uint32_t price = 5000;
    int band_ok = 1, var_ok = 1;
    set_class(2, 5, 0x100, 1, 1000);
    next(3);
    for (int i = 0; i < 37; i++) {
        if (i > 0)
            price += (uint32_t)(i <= 32 ? ((i - 1) * 7) % 13 - 6 : weighted[i - 33]);
        if (i == 4) {
            /* K 3 takes effect as 4 while the conversion keeps kw 5 */
            set_class(2, 3, 0x100, 1, 1000);
            next(3);
        }
        md(0x30, 10, price, 1);
        md_applied++;
        next(4);
        int found = last_band(10, &valid, &low, &high, &cycle);
        if (!(found && valid && low == low10[i] && high == high10[i])) {
            printf("  trade %d: band %u..%u, expected %u..%u\n", i, low, high, low10[i], high10[i]);
            band_ok = 0;
        }
        if (variance(&model.vol[10]) != var10[i]) {
            printf("  trade %d: variance %lld, expected %lld\n", i, (long long)variance(&model.vol[10]),
                   (long long)var10[i]);
            var_ok = 0;
        }
    }
    check(band_ok, "band through warm-up and weighted form");
    check(var_ok, "variance bit-exact, negative warm-up mean floored");
    check(model.vol[10].ew && model.vol[10].n == 32 && model.vol[10].kw == 5, "kw recorded at first change");

    printf("band visibility and malformed market data\n");
    next(40);
    drain_bands();
    md(0x31, 5, 200, 202);
    md_applied++;
    long long a_md = now;
    next(4);
    md(0x30, 5, 0, 1);
    md(0x31, 5, 0, 3);
    md(0x31, 5, 5, 3);
    md(0x32, 5, 5, 3);
    md(0x30, 2048, 5, 3);
    next(4);
    md(0x31, 12, 0xFFFFFFF0u, 0xFFFFFFFEu);
    md_applied++;
    next(4);
    check(last_band(12, &valid, &low, &high, &cycle) && valid && low == 0xFFFFFFF7u - 50 && high == 0xFFFFFFFFu,
          "quote midpoint in 33 bits, high saturates");
    now = a_md + 35;
    s = send(1, 0, 0, 11, 5, 220, 1, 0x9a00, 4, 1, 0, 0);
    now = a_md + 36;
    t = send(1, 0, 0, 11, 5, 220, 1, 0x9a01, 4, 1, 0, 0);
    next(4);
    expect_reason(&s, 11, "old band at A = U + 33");
    expect_reason(&t, 0, "new band at A = U + 34");

    printf("re-band sweep\n");
    next(2100);
    drain_bands();
    w = now;
    mrg_model_write(w, 0x0300, 1);
    mrg_model_write(w + 1, 0x0308, 0x600);
    mrg_model_write(w + 1, 0x030C, 30);
    mrg_model_write(w + 2, 0x0314, 1);
    now = w + 3;
    next(10);
    md(0x31, 6, 10, 12);
    md_applied++;
    long long a_sweep = now;
    next(3000);
    int count = 0, sweep_ok = 1, first = -1, seen9 = 0;
    long long previous = 0;
    int instrument, v, lo, hi;
    while (mrg_model_band_write(&instrument, &v, &lo, &hi, &cycle)) {
        if (count == 0) {
            sweep_ok &= cycle == w + 2 + 3 + 34;
            first = instrument;
        } else if (cycle == a_sweep + 2 + 34) {
            sweep_ok &= instrument == 6;
            count--;
        } else {
            sweep_ok &= instrument == (first + count) % 2048;
            sweep_ok &= cycle == previous + 1 || previous == a_sweep + 2 + 34 - 1;
        }
        if (instrument == 9 && cycle != a_sweep + 2 + 34) {
            /* factor 6.0 on sigma 942 gives 22, raised to the minimum 30 */
            sweep_ok &= v && (uint32_t)lo == 980 && (uint32_t)hi == 1040;
            seen9 = 1;
        }
        previous = cycle;
        count++;
    }
    check(sweep_ok && count == 2048 && seen9, "sweep covers every instrument once around market data");
    check(mrg_model_pending() == 0, "no output left");

    printf("counters\n");
    int counters_ok = mrg_model_counter(0) == accept_count;
    long long rejects = 0;
    for (int c = 1; c <= 20; c++) {
        rejects += reject_count[c];
        if (mrg_model_counter(32 + c) != reject_count[c]) {
            printf("  reject %d: %lld, expected %lld\n", c, mrg_model_counter(32 + c), reject_count[c]);
            counters_ok = 0;
        }
    }
    counters_ok &= mrg_model_counter(1) == rejects;
    counters_ok &= mrg_model_counter(2) == reports_applied && mrg_model_counter(3) == reports_malformed;
    counters_ok &= mrg_model_counter(4) == reports_unknown && mrg_model_counter(5) == reports_unexpected;
    counters_ok &= mrg_model_counter(6) == md_applied && mrg_model_counter(7) == 5;
    if (!counters_ok)
        for (int c = 0; c < 8; c++)
            printf("  counter %d = %lld\n", c, mrg_model_counter(c));
    check(counters_ok, "counters");
    for (int c = 1; c <= 20; c++)
        check(reject_count[c] > 0, "every reason seen");

    printf("reset\n");
    mrg_model_init(1);
    check(!mrg_model_is_open(0x1000) && mrg_model_counter(0) == 0 && mrg_model_pending() == 0, "init clears");

    printf("large build, four lanes in one cycle\n");
    now = 1000;
    set_class(0, 4, 0x100, 0, 50);
    set_instrument(16383, 0x01, 1, 1000, 1000000);
    set_account(1023, 1000, 1000, 100000, 100000, 0, 0);
    md(0x31, 16383, 100, 100);
    next(40);
    s = order(1, 0, 1023, 16383, 100, 10, 0xA000);
    expect_reason(&s, 0, "large build accept");
    x = now;
    report(0x23, 0, 0, 0, 0xA000);
    now = x + 14;
    sent_t lanes[4];
    svBitVecVal words[8];
    for (int lane = 3; lane >= 0; lane--) {
        lanes[lane].arrival = now;
        lanes[lane].beat[0] = 1 | (1023ULL << 32) | (16383ULL << 48);
        lanes[lane].beat[1] = 100 | (1ULL << 32);
        lanes[lane].beat[2] = 0xA100 + (uint64_t)lane;
        lanes[lane].beat[3] = (uint64_t)lane;
        pack(words, lanes[lane].beat);
        mrg_model_order(lane, now, words, 4, 1, 0, 0);
    }
    next(30);
    static const int lane_reason[4] = {16, 16, 0, 0};
    int lanes_ok = 1;
    for (int lane = 0; lane < 4; lane++) {
        int stream = lane_reason[lane] ? 1 : 0;
        long long arrival = 0;
        if (!mrg_model_expect(lane, stream, words, &arrival) || arrival != lanes[lane].arrival)
            lanes_ok = 0;
        else if (stream == 1 && ((words[0] >> 24) & 0xFF) != 16)
            lanes_ok = 0;
    }
    check(lanes_ok, "issue cycles A + 2 to A + 5 meet the release at R + 16 on lane 2");
    check(mrg_model_open_buy(1023) == 200 && mrg_model_pending() == 0, "lanes 2 and 3 reserved");

    test_groups_small();
    test_groups_random();
    test_groups_large();

    test_share_limits();
    test_share_groups();
    test_share_replace();
    test_outside_fills();
    test_share_visibility();
    test_share_read();
    test_shares_random();
    test_shares_large();

    test_plan_collar();
    test_plan_status();
    test_plan_checks();
    test_plan_gap();

    test_stp_cross();
    test_stp_groups();
    test_stp_moves();
    test_stp_reports();
    test_stp_slots();
    test_stp_visibility();
    test_stp_builds();
    test_stp_random();

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
