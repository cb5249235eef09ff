/* Reference model directed tests */
#include <stdio.h>
#include <inttypes.h>

#include "mrg_model.c"

static int passed, failed;
static long long now;
static long long reject_count[21], accept_count;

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
        if (reason >= 1 && reason <= 20)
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

int main(void)
{
    sent_t s, t, u;
    int valid = 0;
    uint32_t low = 0, high = 0;
    long long cycle;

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

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
