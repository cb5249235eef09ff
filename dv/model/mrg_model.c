/* Merenguix-PTR reference model */
#include "mrg_model.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include <limits.h>

__extension__ typedef __int128 i128;
__extension__ typedef unsigned __int128 u128;

#define SAT63 ((i128)INT64_MAX)
#define NEVER (LLONG_MIN / 4)

/* Build parameters */
typedef struct {
    int lanes;
    int report_lanes;
    int md_lanes;
    int instruments;
    int accounts;
    int sessions;
    int sets;
    int set_bits;
    int leg_records;
    int securities;
    int stp_groups;
} build_t;

static const build_t build_small = {1, 1, 1, 2048, 64, 16, 1024, 10, 1024, 512, 16};
static const build_t build_large = {4, 4, 2, 16384, 1024, 64, 8192, 13, 8192, 4096, 64};

/* Unit kinds */
enum { UNIT_SINGLE, UNIT_GROUP, UNIT_BROKEN, UNIT_TIMEOUT };

/* Trading states of the plan, as a status message carries them */
enum { PLAN_UNKNOWN, PLAN_NONE, PLAN_CONTINUOUS, PLAN_AUCTION, PLAN_HALTED };

#define LEG_SEQUENCE 21
#define POSITION_LONG 24
#define POSITION_SHORT 25
#define HALTED 26
#define LIMIT_UP 27
#define LIMIT_DOWN 28
#define SELF_TRADE 29
#define STP_LEVELS 30
#define STP_SLOTS 8
#define READY_RING 4096

static const uint64_t hash_mask[4][13] = {
    {0x7B72CD6DEC4A549FULL, 0x2554A2779A578DCEULL, 0xA882B8D9BC86DDCCULL, 0xE54AF6A657F9DAB0ULL,
     0x57C7F47BE9CEECF1ULL, 0x70850C80ECF2C677ULL, 0x288810CF631403E7ULL, 0x9806A42CBF45E718ULL,
     0x83D68661B1FBE0D2ULL, 0xEFA3EA0FA8D602CCULL, 0xA14CE96815D7F609ULL, 0xFA0E96923565E566ULL,
     0xE4EAFDC40A04AC6EULL},
    {0x33D5868FE1AE5CD1ULL, 0x30F90AA1E9CEEB54ULL, 0x62E33E2C1CF09D5CULL, 0xC6E9C00285E92A46ULL,
     0xF3CFCA373F6C1C04ULL, 0x026DE4BDFBD4D741ULL, 0x594429D95781C787ULL, 0x257B3E4469D04AC3ULL,
     0x9A4FA1AA497D4277ULL, 0xB777AF9DAA4E59B2ULL, 0x9443F3A379D2FAF0ULL, 0x2743CF59018BFA71ULL,
     0x0E04AA3E7799C560ULL},
    {0x1F5CA74561A0CBB6ULL, 0x15CABDA6CA210045ULL, 0x36C17818BD618CFEULL, 0x53E5E04FAE6F9FC5ULL,
     0x03B71CFB878362ACULL, 0xF4C8D8DE32A95861ULL, 0x475DD582F56C8D74ULL, 0xC2AACFC147401CE9ULL,
     0xFFBFD3A681CD779AULL, 0x2187FDC33003620AULL, 0x21237D9E481A16D0ULL, 0x205F509B221120B3ULL,
     0x931F8E00E211CB1DULL},
    {0x7977C21CCF6AD539ULL, 0x4941771D86E69EB6ULL, 0x33459B51F9AA130EULL, 0x4DDA670143B3DCDDULL,
     0xE8BA815BF0A87A4DULL, 0x083DDAEC42AA12AAULL, 0x973632C8EF59DEF7ULL, 0x7FB85C53A5F9BC3DULL,
     0x90A761AE64BB2ECDULL, 0x5D5283E473CA60CEULL, 0x2A543DF5E3E06F77ULL, 0x4DF3875D1D613EB2ULL,
     0x6D16280FB2B2B389ULL},
};

/* Message and record types */
typedef struct {
    int enable;
    uint64_t max_long;
    uint64_t max_short;
} security_t;

typedef struct {
    uint64_t beat[4];
    int nbeats;
    int keep_ok;
} msg_t;

/* One message of a multi-message unit, with its own lane result */
typedef struct {
    msg_t msg;
    long long arrival;
    uint64_t time_ns;
    int kill_in;
    int reason;
    int sell;
    uint32_t qty;
    uint32_t tick;
    uint64_t unit;
    i128 notional;
    int security;
    security_t limits;
} part_t;

typedef struct {
    long long arrival;
    int lane;
    msg_t msg;
    uint64_t time_ns;
    int kill_in;
    long long cycle;
    int kind;
    int parts;
    part_t part[4];
} input_t;

typedef struct {
    int valid;
    int restricted;
    int plan_required;
    int cls;
    uint32_t tick;
    uint32_t max_qty;
    uint64_t max_notional;
    int security;
} instrument_t;

typedef struct {
    uint64_t max_open_buy;
    uint64_t max_open_sell;
    uint64_t max_long;
    uint64_t max_short;
    uint32_t interval;
    uint32_t burst;
    int stp_group;
    int stp_previous;
} account_t;

typedef struct {
    uint32_t k;
    uint32_t factor;
    uint32_t min_width;
    uint32_t max_width;
    uint32_t auc_fraction;
    uint32_t auc_step;
    uint32_t auc_min;
} class_t;

typedef struct {
    uint32_t interval;
    uint32_t burst;
} session_t;

typedef struct {
    long long effective;
    int index;
    union {
        instrument_t instrument;
        account_t account;
        class_t cls;
        session_t session;
        int kill;
        uint32_t timeout;
        security_t security;
    } rec;
} commit_t;

typedef struct {
    long long effective;
    int instrument;
    int valid;
    uint32_t low;
    uint32_t high;
} band_t;

/* Plan entry as orders see it from effective on */
typedef struct {
    long long effective;
    int instrument;
    int state;
    uint32_t low;
    uint32_t high;
} plan_t;

/* Last well-formed status of an instrument */
typedef struct {
    int state;
    uint32_t price;
    uint32_t extension;
    uint32_t low_edge;
    uint32_t high_edge;
} status_t;

typedef struct {
    long long visible;
    int account;
    int sell;
    i128 release;
    i128 position_move;
} exposure_delta_t;

typedef struct {
    uint64_t beat[4];
    long long arrival;
    long long unit_arrival;
    long long message_arrival;
    int index;
    int outcomes;
} output_t;

typedef struct {
    int last_valid;
    uint32_t last;
    int ref_valid;
    uint32_t ref;
    uint32_t n;
    uint32_t kw;
    int ew;
    int64_t m1;
    uint64_t m2;
    int gap;
} vol_t;

typedef struct {
    int used;
    uint64_t id;
    int sell;
    int account;
    int instrument;
    uint32_t tick;
    int live;
    int cancel_pending;
    int replace_pending;
    uint64_t ql;
    uint64_t ul;
    uint64_t qp;
    uint64_t up;
    long long last_applied;
    int group;
    int record;
    int security;
    int live_held;
    int live_slot;
    int pending_held;
    int pending_slot;
} entry_t;

/* Leg record of an open group */
typedef struct {
    int n;
    int sell[4];
    uint32_t tick[4];
    uint64_t unit[4];
    uint64_t qty[4];
    int done[4];
    int security[4];
    int instrument[4];
    int stp_held[4];
    int stp_slot[4];
} leg_record_t;

typedef struct {
    long long from;
    long long to;
} interval_t;

/* Lane sequence state */
typedef struct {
    int open;
    int n;
    int held;
    int session;
    int account;
    uint64_t id;
    part_t part[4];
    long long held_at;
    long long settled;
    int count;
    long long last_arrival;
    int pace;
    long long open_from;
} lane_t;

typedef struct {
    i128 open_buy;
    i128 open_sell;
    i128 position;
} exposure_t;

/* Report effect on a security's shares, seen by orders from visible on */
typedef struct {
    long long visible;
    int security;
    i128 release_buy;
    i128 release_sell;
    i128 position_move;
} share_delta_t;

/* Change of a security's totals, which a share read with W >= counted includes */
typedef struct {
    long long counted;
    int security;
    i128 open_buy;
    i128 open_sell;
    i128 position;
} share_change_t;

typedef struct {
    long long cycle_w;
    int index;
} share_read_t;

/* Level slot. live counts every applied event, seen what an order checks against. */
typedef struct {
    int group;
    int sell;
    uint32_t price;
} stp_tag_t;

typedef struct {
    stp_tag_t tag;
    int live;
    int seen;
} stp_level_t;

/* References a report removed from a slot, seen by orders from visible on */
typedef struct {
    long long visible;
    int instrument;
    int slot;
    int amount;
} stp_delta_t;

/* Change of a slot, which a level read with W >= counted includes */
typedef struct {
    long long counted;
    int instrument;
    int slot;
    int amount;
    int claim;
    stp_tag_t before;
} stp_change_t;

/* Growable FIFO */
typedef struct {
    char *data;
    size_t elem;
    size_t head;
    size_t tail;
    size_t cap;
} fifo_t;

static void fifo_init(fifo_t *f, size_t elem)
{
    free(f->data);
    f->data = NULL;
    f->elem = elem;
    f->head = f->tail = f->cap = 0;
}

static size_t fifo_count(const fifo_t *f) { return f->tail - f->head; }

static void *fifo_at(const fifo_t *f, size_t i) { return f->data + (f->head + i) * f->elem; }

static void *fifo_peek(const fifo_t *f) { return fifo_count(f) ? fifo_at(f, 0) : NULL; }

static void *fifo_push(fifo_t *f)
{
    if (f->tail == f->cap) {
        if (f->head > f->cap / 2) {
            memmove(f->data, f->data + f->head * f->elem, fifo_count(f) * f->elem);
            f->tail -= f->head;
            f->head = 0;
        } else {
            size_t cap = f->cap ? f->cap * 2 : 64;
            char *data = (char *)realloc(f->data, cap * f->elem);
            if (!data)
                abort();
            f->data = data;
            f->cap = cap;
        }
    }
    void *slot = f->data + f->tail * f->elem;
    f->tail++;
    memset(slot, 0, f->elem);
    return slot;
}

static void fifo_pop(fifo_t *f)
{
    if (fifo_count(f))
        f->head++;
    if (f->head == f->tail)
        f->head = f->tail = 0;
}

/* Commit history read through a cursor */
typedef struct {
    fifo_t *history;
    size_t next;
} view_t;

/* Model state */
static struct {
    build_t cfg;
    int ready;

    fifo_t order_arrivals, report_arrivals, md_arrivals;
    fifo_t orders, reports, md;
    long long last_issue, last_report_merge, last_md_merge;

    fifo_t instrument_history, account_history, class_history, session_history, kill_history;
    view_t instrument_order_view, instrument_md_view, class_md_view;
    view_t account_view, session_view, kill_view;
    instrument_t *instrument_order, *instrument_md;
    account_t *account;
    session_t *session;
    class_t cls[16];
    int kill;

    instrument_t stage_instrument;
    int stage_instrument_index;
    account_t stage_account;
    int stage_account_index;
    class_t stage_class;
    int stage_class_index;
    session_t stage_session;
    int stage_session_index;

    fifo_t sweep_starts;
    long long sweep_cycle;
    int sweep_position;
    int sweep_remaining;
    vol_t *vol;

    fifo_t band_pending;
    band_t *band;
    fifo_t band_writes;

    status_t *status;
    fifo_t plan_pending;
    plan_t *plan;
    fifo_t plan_writes;

    entry_t *table;
    exposure_t *exposure_now;
    exposure_t *exposure_seen;
    fifo_t exposure_deltas;
    uint64_t *session_tat;
    uint64_t *account_tat;

    fifo_t outputs[4][2];
    uint64_t counters[128];
    fifo_t counts;

    lane_t lane[4];
    fifo_t open_intervals[4];
    fifo_t timeout_history;
    int ready_mode;
    long long ready_stamp[4][READY_RING];
    unsigned char ready_bit[4][READY_RING];

    leg_record_t *legs;
    int *leg_stack;
    int leg_stack_top;
    fifo_t leg_takes, leg_frees;

    fifo_t security_history;
    view_t security_view, instrument_report_view;
    security_t *security_limits;
    instrument_t *instrument_report;
    security_t stage_security;
    int stage_security_index;
    exposure_t *shares_now;
    exposure_t *shares_seen;
    fifo_t share_deltas, share_changes, share_reads;
    i128 snapshot[3];
    long long committed_until;

    stp_level_t *stp;
    fifo_t stp_deltas, stp_changes, stp_reads;
    int stp_index;
    stp_level_t stp_snapshot[STP_SLOTS];
} model;

/* Counter increments stay listed with the cycle they take effect in, because commits run up to eleven
   cycles ahead of the testbench and a read must not see them early. */
typedef struct {
    long long cycle;
    int index;
    uint64_t amount;
} count_t;

#define COUNT_KEEP 1024

static void count(int index, uint64_t amount, long long cycle)
{
    model.counters[index] += amount;
    count_t *c = (count_t *)fifo_push(&model.counts);
    c->cycle = cycle;
    c->index = index;
    c->amount = amount;
}

/* Drop increments that no read can still precede */
static void count_prune(long long cycle)
{
    const count_t *c;
    while ((c = (const count_t *)fifo_peek(&model.counts)) && c->cycle < cycle - COUNT_KEEP)
        fifo_pop(&model.counts);
}

/* Arithmetic helpers */
static i128 floor_shift(i128 value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value + (((i128)1 << shift) - 1)) >> shift);
}

static int64_t wrap_signed(i128 value, int bits)
{
    u128 mask = ((u128)1 << bits) - 1;
    u128 raw = (u128)value & mask;
    if (raw >> (bits - 1))
        return (int64_t)((i128)raw - ((i128)1 << bits));
    return (int64_t)raw;
}

static uint64_t wrap_unsigned(i128 value, int bits)
{
    return (uint64_t)((u128)value & (((u128)1 << bits) - 1));
}

static i128 saturate(i128 value, i128 limit)
{
    if (value > limit)
        return limit;
    if (value < -limit)
        return -limit;
    return value;
}

static uint64_t isqrt48(uint64_t value)
{
    uint64_t root = 0;
    uint64_t rem = value;
    uint64_t bit = (uint64_t)1 << 46;

    /* Restoring square root, two bits per step */
    while (bit > value)
        bit >>= 2;
    while (bit) {
        if (rem >= root + bit) {
            rem -= root + bit;
            root = (root >> 1) + bit;
        } else {
            root >>= 1;
        }
        bit >>= 2;
    }
    return root;
}

static uint64_t beat_of(const svBitVecVal *beats, int i)
{
    if (!beats)
        return 0;
    return (uint64_t)beats[2 * i] | ((uint64_t)beats[2 * i + 1] << 32);
}

static void load_msg(msg_t *m, const svBitVecVal *beats, int nbeats, int keep_ok)
{
    for (int i = 0; i < 4; i++)
        m->beat[i] = beat_of(beats, i);
    m->nbeats = nbeats;
    m->keep_ok = keep_ok;
}

static int well_shaped(const msg_t *m) { return m->nbeats == 4 && m->keep_ok; }

/* Insert in (arrival, lane) order */
static input_t *arrival_insert(fifo_t *f, long long cycle, int lane)
{
    input_t *slot = (input_t *)fifo_push(f);
    size_t i = fifo_count(f) - 1;
    while (i > 0) {
        input_t *prev = (input_t *)fifo_at(f, i - 1);
        if (prev->arrival < cycle || (prev->arrival == cycle && prev->lane <= lane))
            break;
        memcpy(fifo_at(f, i), prev, sizeof(input_t));
        i--;
    }
    slot = (input_t *)fifo_at(f, i);
    memset(slot, 0, sizeof(*slot));
    slot->arrival = cycle;
    slot->lane = lane;
    return slot;
}

/* Commit histories */
static commit_t *history_push(fifo_t *f, long long effective, int index)
{
    commit_t *c = (commit_t *)fifo_push(f);
    c->effective = effective;
    c->index = index;
    return c;
}

static const commit_t *view_next(view_t *v, long long cycle)
{
    if (v->next >= fifo_count(v->history))
        return NULL;
    const commit_t *c = (const commit_t *)fifo_at(v->history, v->next);
    if (c->effective > cycle)
        return NULL;
    v->next++;
    return c;
}

static void catch_up_instrument_order(long long arrival)
{
    const commit_t *c;
    while ((c = view_next(&model.instrument_order_view, arrival)))
        model.instrument_order[c->index] = c->rec.instrument;
}

static void catch_up_security(long long arrival)
{
    const commit_t *c;
    while ((c = view_next(&model.security_view, arrival)))
        model.security_limits[c->index] = c->rec.security;
}

/* The report copy of the instrument record, for outside fills */
static void catch_up_instrument_report(long long merge)
{
    const commit_t *c;
    while ((c = view_next(&model.instrument_report_view, merge)))
        model.instrument_report[c->index] = c->rec.instrument;
}

static void catch_up_md(long long merge)
{
    const commit_t *c;
    while ((c = view_next(&model.instrument_md_view, merge)))
        model.instrument_md[c->index] = c->rec.instrument;
    while ((c = view_next(&model.class_md_view, merge)))
        model.cls[c->index] = c->rec.cls;
}

static void catch_up_issue(long long issue)
{
    const commit_t *c;
    while ((c = view_next(&model.account_view, issue)))
        model.account[c->index] = c->rec.account;
    while ((c = view_next(&model.session_view, issue)))
        model.session[c->index] = c->rec.session;

    /* Reports become visible to exposure at R + 16 */
    exposure_delta_t *d;
    while ((d = (exposure_delta_t *)fifo_peek(&model.exposure_deltas)) && d->visible <= issue) {
        exposure_t *e = &model.exposure_seen[d->account];
        if (d->sell)
            e->open_sell -= d->release;
        else
            e->open_buy -= d->release;
        e->position = saturate(e->position + d->position_move, SAT63);
        fifo_pop(&model.exposure_deltas);
    }

    /* Share releases and positions likewise */
    share_delta_t *sd;
    while ((sd = (share_delta_t *)fifo_peek(&model.share_deltas)) && sd->visible <= issue) {
        exposure_t *e = &model.shares_seen[sd->security];
        e->open_buy -= sd->release_buy;
        e->open_sell -= sd->release_sell;
        e->position = saturate(e->position + sd->position_move, SAT63);
        fifo_pop(&model.share_deltas);
    }

    /* Level removals likewise */
    stp_delta_t *ld;
    while ((ld = (stp_delta_t *)fifo_peek(&model.stp_deltas)) && ld->visible <= issue) {
        model.stp[(size_t)ld->instrument * STP_SLOTS + ld->slot].seen -= ld->amount;
        fifo_pop(&model.stp_deltas);
    }
}

static int kill_at(long long arrival)
{
    const commit_t *c;
    while ((c = view_next(&model.kill_view, arrival)))
        model.kill = c->rec.kill;
    return model.kill;
}

static void catch_up_band(long long arrival)
{
    band_t *b;
    while ((b = (band_t *)fifo_peek(&model.band_pending)) && b->effective <= arrival) {
        model.band[b->instrument] = *b;
        fifo_pop(&model.band_pending);
    }
}

static void catch_up_plan(long long arrival)
{
    plan_t *p;
    while ((p = (plan_t *)fifo_peek(&model.plan_pending)) && p->effective <= arrival) {
        model.plan[p->instrument] = *p;
        fifo_pop(&model.plan_pending);
    }
}

/* Plan check of a new order, replace or leg, ranked after every other reason */
static int plan_check(const plan_t *plan, int plan_required, int sell, uint32_t price)
{
    if (plan->state == PLAN_HALTED || (plan->state == PLAN_UNKNOWN && plan_required))
        return HALTED;
    if (plan->state != PLAN_CONTINUOUS && plan->state != PLAN_AUCTION)
        return 0;
    if (!sell && price > plan->high)
        return LIMIT_UP;
    if (sell && price < plan->low)
        return LIMIT_DOWN;
    return 0;
}

/* Volatility and band */
static uint32_t effective_k(uint32_t k)
{
    if (k < 4)
        return 4;
    if (k > 10)
        return 10;
    return k;
}

/* Return the Q16 variance, or -1 when it is not defined */
static int64_t variance(const vol_t *v)
{
    if (!v->ew && v->n < 2)
        return -1;

    i128 mean, msq;
    if (v->ew) {
        mean = v->m1;
        msq = v->m2;
    } else {
        i128 recip = ((i128)1 << 24) / v->n;
        mean = floor_shift((i128)v->m1 * recip, 8);
        msq = ((i128)v->m2 * recip) >> 8;
    }
    i128 var = msq - ((mean * mean) >> 16);
    if (var < 0)
        var = 0;
    return (int64_t)wrap_unsigned(var, 48);
}

static void write_band(int instrument, long long merge)
{
    const vol_t *v = &model.vol[instrument];
    const class_t *c = &model.cls[model.instrument_md[instrument].cls & 15];
    int64_t var = variance(v);
    uint64_t width;

    if (var >= 0) {
        uint64_t sigma = isqrt48((uint64_t)var);
        width = (sigma * c->factor) >> 16;
        if (width < c->min_width)
            width = c->min_width;
        if (width > c->max_width)
            width = c->max_width;
    } else {
        width = c->max_width;
    }

    band_t b = {merge + 34, instrument, 0, 0, 0};
    if (v->ref_valid) {
        i128 low = (i128)v->ref - width;
        i128 high = (i128)v->ref + width;
        b.valid = 1;
        b.low = low < 0 ? 0 : (uint32_t)low;
        b.high = high > 0xFFFFFFFF ? 0xFFFFFFFFu : (uint32_t)high;
    }
    *(band_t *)fifo_push(&model.band_pending) = b;
    *(band_t *)fifo_push(&model.band_writes) = b;
}

/* Auction collar around P, widened by e extensions */
static void auction_edges(uint32_t price, uint32_t extension, const class_t *c, uint32_t *low, uint32_t *high)
{
    uint64_t fraction = (uint64_t)c->auc_fraction + (uint64_t)extension * c->auc_step;
    if (fraction > 0xFFFF)
        fraction = 0xFFFF;
    uint64_t rounded = ((uint64_t)price * fraction + 0x8000) >> 16;
    uint64_t width = rounded > c->auc_min ? rounded : c->auc_min;
    uint64_t top = (uint64_t)price + width;
    *low = width > price ? 0 : (uint32_t)(price - width);
    *high = top > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)top;
}

static void write_plan(int instrument, long long merge)
{
    const status_t *st = &model.status[instrument];
    plan_t p = {merge + 34, instrument, st->state, 0, 0};
    if (st->state == PLAN_CONTINUOUS) {
        p.low = st->low_edge;
        p.high = st->high_edge;
    } else if (st->state == PLAN_AUCTION) {
        auction_edges(st->price, st->extension, &model.cls[model.instrument_md[instrument].cls & 15], &p.low,
                      &p.high);
    }
    *(plan_t *)fifo_push(&model.plan_pending) = p;
    *(plan_t *)fifo_push(&model.plan_writes) = p;
}

/* A status moves the gap flag and writes the plan entry, never a band */
static void apply_status(const input_t *in)
{
    const uint64_t *beat = in->msg.beat;
    int instrument = (int)(beat[0] >> 48);
    status_t *st = &model.status[instrument];
    vol_t *v = &model.vol[instrument];

    catch_up_md(in->cycle);

    st->state = (int)((beat[0] >> 8) & 15);
    st->extension = (uint32_t)((beat[0] >> 12) & 15);
    st->price = (uint32_t)(beat[0] >> 16);
    st->low_edge = (uint32_t)beat[1];
    st->high_edge = (uint32_t)(beat[1] >> 32);

    if (st->state == PLAN_AUCTION || st->state == PLAN_HALTED) {
        v->gap = 1;
        v->last_valid = 0;
    } else {
        v->gap = 0;
    }

    count(6, 1, in->cycle);
    count(14, 1, in->cycle);
    write_plan(instrument, in->cycle);
}

static void apply_md(const input_t *in)
{
    const uint64_t *beat = in->msg.beat;
    int instrument = (int)(beat[0] >> 48);
    uint32_t price = (uint32_t)beat[1];
    uint32_t ask = (uint32_t)(beat[1] >> 32);
    vol_t *v = &model.vol[instrument];

    if ((beat[0] & 0xFF) == 0x32) {
        apply_status(in);
        return;
    }

    catch_up_md(in->cycle);

    if ((beat[0] & 0xFF) == 0x31) {
        v->ref = (uint32_t)(((uint64_t)price + ask) >> 1);
        v->ref_valid = 1;
    } else if (v->gap) {
        /* Prints in an auction or halt move the prices only */
        v->last = price;
        v->ref = price;
        v->ref_valid = 1;
    } else if (!v->last_valid) {
        v->last = price;
        v->last_valid = 1;
        v->ref = price;
        v->ref_valid = 1;
    } else {
        uint32_t k = effective_k(model.cls[model.instrument_md[instrument].cls & 15].k);
        int64_t d = (int64_t)price - (int64_t)v->last;
        if (d > 32767)
            d = 32767;
        if (d < -32768)
            d = -32768;
        v->last = price;
        v->ref = price;
        v->ref_valid = 1;

        if (!v->ew) {
            if (v->n == 0)
                v->kw = k;
            v->n++;
            v->m1 = wrap_signed((i128)v->m1 + d, 34);
            v->m2 = wrap_unsigned((i128)v->m2 + d * d, 48);
            if (v->n == (1u << v->kw)) {
                v->m1 = wrap_signed((i128)v->m1 * ((i128)1 << (16 - v->kw)), 34);
                v->m2 = wrap_unsigned((i128)v->m2 << (16 - v->kw), 48);
                v->ew = 1;
            }
        } else {
            v->m1 = wrap_signed((i128)v->m1 - floor_shift(v->m1, (int)k) + (i128)d * ((i128)1 << (16 - k)), 34);
            v->m2 = wrap_unsigned((i128)v->m2 - (v->m2 >> k) + ((i128)(d * d) << (16 - k)), 48);
        }
    }

    count(6, 1, in->cycle);
    write_band(instrument, in->cycle);
}

/* Run market-data merges and sweep operations up to cycle */
static void run_md(long long until)
{
    long long c = model.sweep_cycle;

    while (c <= until) {
        long long *start = (long long *)fifo_peek(&model.sweep_starts);
        input_t *md = (input_t *)fifo_peek(&model.md);

        /* Skip idle cycles */
        if (model.sweep_remaining == 0) {
            long long next = until + 1;
            if (start && *start < next)
                next = *start;
            if (md && md->cycle < next)
                next = md->cycle;
            if (next > c)
                c = next;
            if (c > until)
                break;
        }

        while ((start = (long long *)fifo_peek(&model.sweep_starts)) && *start <= c) {
            model.sweep_remaining = model.cfg.instruments;
            fifo_pop(&model.sweep_starts);
        }

        md = (input_t *)fifo_peek(&model.md);
        if (md && md->cycle == c) {
            apply_md(md);
            fifo_pop(&model.md);
        } else if (model.sweep_remaining > 0) {
            catch_up_md(c);
            write_band(model.sweep_position, c);
            if (model.status[model.sweep_position].state == PLAN_AUCTION)
                write_plan(model.sweep_position, c);
            model.sweep_position = (model.sweep_position + 1) % model.cfg.instruments;
            model.sweep_remaining--;
        }
        c++;
    }
    if (c > model.sweep_cycle)
        model.sweep_cycle = c;
}

/* Open-order table */
static int set_of(uint64_t id, int bank)
{
    int set = 0;
    for (int j = 0; j < model.cfg.set_bits; j++)
        set |= __builtin_parityll(id & hash_mask[bank][j]) << j;
    return set;
}

static entry_t *table_slot(int bank, int set, int way)
{
    return &model.table[((size_t)bank * model.cfg.sets + set) * 4 + way];
}

static entry_t *lookup(uint64_t id)
{
    for (int bank = 0; bank < 4; bank++) {
        int set = set_of(id, bank);
        for (int way = 0; way < 4; way++) {
            entry_t *e = table_slot(bank, set, way);
            if (e->used && e->id == id)
                return e;
        }
    }
    return NULL;
}

static entry_t *free_slot(uint64_t id)
{
    int best_bank = -1, best_free = 0, best_set = 0;
    for (int bank = 0; bank < 4; bank++) {
        int set = set_of(id, bank);
        int free_ways = 0;
        for (int way = 0; way < 4; way++)
            free_ways += !table_slot(bank, set, way)->used;
        if (free_ways > best_free) {
            best_free = free_ways;
            best_bank = bank;
            best_set = set;
        }
    }
    if (best_bank < 0)
        return NULL;
    for (int way = 0; way < 4; way++)
        if (!table_slot(best_bank, best_set, way)->used)
            return table_slot(best_bank, best_set, way);
    return NULL;
}

static i128 reservation(const entry_t *e)
{
    i128 r;
    if (e->replace_pending) {
        uint64_t q = e->ql > e->qp ? e->ql : e->qp;
        uint64_t u = e->ul > e->up ? e->ul : e->up;
        r = (i128)q * u;
    } else {
        r = (i128)e->ql * e->ul;
    }
    return r > SAT63 ? SAT63 : r;
}

/* Shares that a single order reserves */
static uint64_t share_reservation(const entry_t *e)
{
    if (e->replace_pending && e->qp > e->ql)
        return e->qp;
    return e->ql;
}

static void share_log(int security, long long counted, i128 open_buy, i128 open_sell, i128 position)
{
    share_change_t *c = (share_change_t *)fifo_push(&model.share_changes);
    c->counted = counted;
    c->security = security;
    c->open_buy = open_buy;
    c->open_sell = open_sell;
    c->position = position;
}

/* Reservation of an accepted unit, seen by every later unit */
static void share_reserve(int security, int sell, i128 amount, long long commit)
{
    if (amount == 0)
        return;
    exposure_t *sides[2] = {&model.shares_now[security], &model.shares_seen[security]};
    for (int i = 0; i < 2; i++) {
        if (sell)
            sides[i]->open_sell += amount;
        else
            sides[i]->open_buy += amount;
    }
    share_log(security, commit + 4, sell ? 0 : amount, sell ? amount : 0, 0);
}

/* Release and position move of a report with merge cycle merge, seen by orders from R + 16 */
static void share_release(int security, i128 release_buy, i128 release_sell, i128 move, long long merge)
{
    if (release_buy == 0 && release_sell == 0 && move == 0)
        return;
    exposure_t *now = &model.shares_now[security];
    i128 before = now->position;
    now->open_buy -= release_buy;
    now->open_sell -= release_sell;
    now->position = saturate(now->position + move, SAT63);

    share_delta_t *d = (share_delta_t *)fifo_push(&model.share_deltas);
    d->visible = merge + 16;
    d->security = security;
    d->release_buy = release_buy;
    d->release_sell = release_sell;
    d->position_move = move;

    /* Log the saturated step, so that a read can take the later ones back off */
    share_log(security, merge + 21, -release_buy, -release_sell, now->position - before);
}

/* Share check of one leg against the limits it read at its arrival */
static int share_check(const security_t *limits, int security, int sell, i128 amount)
{
    if (!limits->enable)
        return 0;
    const exposure_t *e = &model.shares_seen[security];
    if (!sell)
        return e->position + e->open_buy + amount > (i128)limits->max_long ? POSITION_LONG : 0;
    return e->open_sell - e->position + amount > (i128)limits->max_short ? POSITION_SHORT : 0;
}

/* Share read: the security's totals less every change that the read does not count yet */
static void share_read_resolve(int force)
{
    const share_read_t *r;
    while ((r = (const share_read_t *)fifo_peek(&model.share_reads)) &&
           (force || r->cycle_w - 4 <= model.committed_until)) {
        i128 value[3] = {0, 0, 0};
        if (r->index < model.cfg.securities) {
            const exposure_t *now = &model.shares_now[r->index];
            value[0] = now->position;
            value[1] = now->open_buy;
            value[2] = now->open_sell;
            for (size_t i = 0; i < fifo_count(&model.share_changes); i++) {
                const share_change_t *c = (const share_change_t *)fifo_at(&model.share_changes, i);
                if (c->security != r->index || c->counted <= r->cycle_w)
                    continue;
                value[0] -= c->position;
                value[1] -= c->open_buy;
                value[2] -= c->open_sell;
            }
        }
        memcpy(model.snapshot, value, sizeof(value));
        fifo_pop(&model.share_reads);
    }
}

static void share_prune(long long cycle)
{
    const share_change_t *c;
    while ((c = (const share_change_t *)fifo_peek(&model.share_changes)) && c->counted < cycle - COUNT_KEEP)
        fifo_pop(&model.share_changes);
}

/* Level table */
static stp_level_t *stp_row(int instrument) { return &model.stp[(size_t)instrument * STP_SLOTS]; }

static int stp_same(const stp_tag_t *a, const stp_tag_t *b)
{
    return a->group == b->group && a->sell == b->sell && a->price == b->price;
}

/* A live level of group or previous on the other side, at or through the price */
static int stp_crosses(int instrument, int group, int previous, int sell, uint32_t price)
{
    const stp_level_t *row = stp_row(instrument);
    for (int k = 0; k < STP_SLOTS; k++) {
        const stp_tag_t *t = &row[k].tag;
        if (!row[k].seen || t->sell == sell)
            continue;
        if (!((group && t->group == group) || (previous && t->group == previous)))
            continue;
        if (sell ? t->price >= price : t->price <= price)
            return 1;
    }
    return 0;
}

/* Lowest slot from first to last with the tag and a live count */
static int stp_join(const stp_level_t *row, int first, int last, const stp_tag_t *tag)
{
    for (int k = first; k <= last; k++)
        if (row[k].seen && stp_same(&row[k].tag, tag))
            return k;
    return -1;
}

static int stp_free_in_bank(const stp_level_t *row, int bank)
{
    for (int k = 2 * bank; k < 2 * bank + 2; k++)
        if (!row[k].seen)
            return k;
    return -1;
}

/* Slot of a new order or replace, -1 when the row has no room */
static int stp_choose(int instrument, const stp_tag_t *tag)
{
    const stp_level_t *row = stp_row(instrument);
    int k = stp_join(row, 0, STP_SLOTS - 1, tag);
    if (k >= 0)
        return k;

    /* Bank with the most free slots, the highest on ties */
    int best = -1, most = 0;
    for (int bank = 0; bank < STP_SLOTS / 2; bank++) {
        int free_slots = !row[2 * bank].seen + !row[2 * bank + 1].seen;
        if (free_slots && free_slots >= most) {
            most = free_slots;
            best = bank;
        }
    }
    return best < 0 ? -1 : stp_free_in_bank(row, best);
}

/* Slot of leg j, in bank j only */
static int stp_choose_leg(int instrument, int bank, const stp_tag_t *tag)
{
    const stp_level_t *row = stp_row(instrument);
    int k = stp_join(row, 2 * bank, 2 * bank + 1, tag);
    return k >= 0 ? k : stp_free_in_bank(row, bank);
}

/* Check of a new order or replace, leg 0 at its own price */
static int stp_check(int account, int instrument, int sell, uint32_t price, int *slot)
{
    const account_t *acc = &model.account[account];
    *slot = -1;
    if (!acc->stp_group && !acc->stp_previous)
        return 0;
    if (stp_crosses(instrument, acc->stp_group, acc->stp_previous, sell, price))
        return SELF_TRADE;
    if (!acc->stp_group)
        return 0;
    stp_tag_t tag = {acc->stp_group, sell, price};
    *slot = stp_choose(instrument, &tag);
    return *slot < 0 ? STP_LEVELS : 0;
}

/* Check of every leg of a group, which do not see each other's references */
static int stp_check_group(const input_t *in, int account, int slot[4])
{
    const account_t *acc = &model.account[account];
    int crossed = 0, short_of = 0;

    for (int j = 0; j < 4; j++)
        slot[j] = -1;
    if (!acc->stp_group && !acc->stp_previous)
        return 0;
    for (int j = 0; j < in->parts; j++) {
        const part_t *p = &in->part[j];
        int instrument = (int)(p->msg.beat[0] >> 48);
        uint32_t price = (uint32_t)p->msg.beat[1];
        crossed |= stp_crosses(instrument, acc->stp_group, acc->stp_previous, p->sell, price);

        /* Legs crossing each other, the buy at or above the sell */
        for (int i = 0; i < j; i++) {
            const part_t *q = &in->part[i];
            uint32_t other = (uint32_t)q->msg.beat[1];
            if ((int)(q->msg.beat[0] >> 48) == instrument && q->sell != p->sell)
                crossed |= p->sell ? other >= price : price >= other;
        }

        if (acc->stp_group) {
            stp_tag_t tag = {acc->stp_group, p->sell, price};
            slot[j] = stp_choose_leg(instrument, j, &tag);
            short_of |= slot[j] < 0;
        }
    }
    if (crossed)
        return SELF_TRADE;
    return short_of ? STP_LEVELS : 0;
}

static void stp_log(long long counted, int instrument, int slot, int amount, int claim, const stp_tag_t *before)
{
    stp_change_t *c = (stp_change_t *)fifo_push(&model.stp_changes);
    c->counted = counted;
    c->instrument = instrument;
    c->slot = slot;
    c->amount = amount;
    c->claim = claim;
    c->before = *before;
}

/* Join or claim at a commit. A slot that orders see free holds no reference that a report could still remove. */
static void stp_take(int instrument, int slot, const stp_tag_t *tag, long long commit)
{
    stp_level_t *level = &stp_row(instrument)[slot];
    int claim = !level->seen;
    stp_log(commit + 4, instrument, slot, 1, claim, &level->tag);
    if (claim)
        level->tag = *tag;
    level->live++;
    level->seen++;
}

/* Removal by a report with merge cycle merge, seen by orders from R + 16 */
static void stp_remove(int instrument, int slot, int amount, long long merge)
{
    if (amount <= 0)
        return;
    stp_level_t *level = &stp_row(instrument)[slot];
    level->live -= amount;
    stp_delta_t *d = (stp_delta_t *)fifo_push(&model.stp_deltas);
    d->visible = merge + 16;
    d->instrument = instrument;
    d->slot = slot;
    d->amount = amount;
    stp_log(merge + 21, instrument, slot, -amount, 0, &level->tag);
}

/* References of a single order per slot of its instrument */
static void stp_refs(const entry_t *e, int refs[STP_SLOTS])
{
    memset(refs, 0, STP_SLOTS * sizeof(int));
    if (e->live_held)
        refs[e->live_slot]++;
    if (e->replace_pending && e->pending_held)
        refs[e->pending_slot]++;
}

/* Level read: the row less every change that the read does not count yet, undone newest first */
static void stp_read_resolve(int force)
{
    const share_read_t *r;
    while ((r = (const share_read_t *)fifo_peek(&model.stp_reads)) &&
           (force || r->cycle_w - 4 <= model.committed_until)) {
        stp_level_t value[STP_SLOTS];
        memset(value, 0, sizeof(value));
        if (r->index < model.cfg.instruments) {
            memcpy(value, stp_row(r->index), sizeof(value));
            for (size_t i = fifo_count(&model.stp_changes); i > 0; i--) {
                const stp_change_t *c = (const stp_change_t *)fifo_at(&model.stp_changes, i - 1);
                if (c->instrument != r->index || c->counted <= r->cycle_w)
                    continue;
                value[c->slot].live -= c->amount;
                if (c->claim)
                    value[c->slot].tag = c->before;
            }
        }
        for (int k = 0; k < STP_SLOTS; k++)
            if (!value[k].live)
                memset(&value[k], 0, sizeof(value[k]));
        memcpy(model.stp_snapshot, value, sizeof(value));
        fifo_pop(&model.stp_reads);
    }
}

static void stp_prune(long long cycle)
{
    const stp_change_t *c;
    while ((c = (const stp_change_t *)fifo_peek(&model.stp_changes)) && c->counted < cycle - COUNT_KEEP)
        fifo_pop(&model.stp_changes);
}

/* Leg records */
static void push_cycle(fifo_t *f, long long cycle) { *(long long *)fifo_push(f) = cycle; }

/* Entries of a sorted cycle list at or below cycle */
static size_t count_upto(const fifo_t *f, long long cycle)
{
    size_t lo = 0, hi = fifo_count(f);
    while (lo < hi) {
        size_t mid = (lo + hi) / 2;
        if (*(long long *)fifo_at(f, mid) <= cycle)
            lo = mid + 1;
        else
            hi = mid;
    }
    return lo;
}

/* Free records as a group committing in cycle counts them */
static long long leg_free_at(long long cycle)
{
    return (long long)model.cfg.leg_records - (long long)count_upto(&model.leg_takes, cycle - 1) +
           (long long)count_upto(&model.leg_frees, cycle);
}

static void push_delta(long long visible, int account, int sell, i128 release, i128 move)
{
    exposure_delta_t *d = (exposure_delta_t *)fifo_push(&model.exposure_deltas);
    d->visible = visible;
    d->account = account;
    d->sell = sell;
    d->release = release;
    d->position_move = move;
}

/* Report on a group entry */
static void apply_group_report(const input_t *in, entry_t *e)
{
    const uint64_t *beat = in->msg.beat;
    int type = (int)(beat[0] & 0xFF);
    int request = (int)((beat[0] >> 8) & 0xFF);
    int leg = (int)((beat[0] >> 16) & 0xFF);
    uint32_t price = (uint32_t)beat[1];
    uint32_t qty = (uint32_t)(beat[1] >> 32);
    long long merge = in->cycle;
    leg_record_t *g = &model.legs[e->record];
    int fill = type == 0x21 || type == 0x22;

    int expected = 0;
    if (type == 0x20)
        expected = !e->live;
    else if (fill)
        expected = leg < g->n && !g->done[leg];
    else if (type == 0x23)
        expected = 1;
    else if (type == 0x25)
        expected = request == 1 ? !e->live : request == 2 ? e->cancel_pending : 0;
    if (!expected) {
        count(5, 1, merge + 9);
        return;
    }

    uint64_t before[4];
    int held[4];
    for (int j = 0; j < g->n; j++) {
        before[j] = g->qty[j];
        held[j] = g->stp_held[j] && !g->done[j];
    }

    i128 move = 0;
    int closes = 0;
    if (type == 0x20) {
        e->live = 1;
    } else if (fill) {
        move = (i128)qty * price * g->tick[leg];
        if (g->sell[leg])
            move = -move;
        if (type == 0x21) {
            g->qty[leg] = g->qty[leg] > qty ? g->qty[leg] - qty : 0;
        } else {
            g->qty[leg] = 0;
            g->done[leg] = 1;
            closes = 1;
            for (int j = 0; j < g->n; j++)
                closes &= g->done[j];
        }
        e->live = 1;
    } else if (type == 0x23 || request == 1) {
        closes = 1;
    } else {
        e->cancel_pending = 0;
    }
    if (closes)
        for (int j = 0; j < g->n; j++)
            g->qty[j] = 0;

    /* Release the change in every leg's reservation */
    i128 release[2] = {0, 0};
    for (int j = 0; j < g->n; j++)
        release[g->sell[j]] += (i128)(before[j] - g->qty[j]) * g->unit[j];

    exposure_t *now = &model.exposure_now[e->account];
    now->open_buy -= release[0];
    now->open_sell -= release[1];
    now->position = saturate(now->position + move, SAT63);
    push_delta(merge + 16, e->account, 0, release[0], move);
    push_delta(merge + 16, e->account, 1, release[1], 0);

    /* Shares per leg, each on its own security and side */
    for (int j = 0; j < g->n; j++) {
        i128 shares = (i128)(before[j] - g->qty[j]);
        i128 shift = 0;
        if (fill && j == leg)
            shift = g->sell[j] ? -(i128)qty : (i128)qty;
        share_release(g->security[j], g->sell[j] ? 0 : shares, g->sell[j] ? shares : 0, shift, merge);
    }

    /* Levels of the legs that are done or closed now */
    for (int j = 0; j < g->n; j++)
        if (held[j] && (closes || g->done[j]))
            stp_remove(g->instrument[j], g->stp_slot[j], 1, merge);

    e->last_applied = merge + 9;
    if (closes) {
        e->used = 0;
        model.leg_stack[model.leg_stack_top++] = e->record;
        push_cycle(&model.leg_frees, merge + 12);
    }
    count(2, 1, merge + 9);
}

/* Outside fill, evaluated at R + 9 against the report copy of its instrument */
static void apply_outside(const input_t *in)
{
    const uint64_t *beat = in->msg.beat;
    int sell = (int)((beat[0] >> 8) & 1);
    int account = (int)((beat[0] >> 32) & 0xFFFF);
    int instrument = (int)(beat[0] >> 48);
    uint32_t price = (uint32_t)beat[1];
    uint32_t qty = (uint32_t)(beat[1] >> 32);
    long long merge = in->cycle;

    catch_up_instrument_report(merge);
    const instrument_t *ins = &model.instrument_report[instrument];
    if (!ins->valid) {
        count(13, 1, merge + 9);
        return;
    }

    i128 move = (i128)qty * price * ins->tick;
    i128 shift = qty;
    if (sell) {
        move = -move;
        shift = -shift;
    }
    exposure_t *now = &model.exposure_now[account];
    now->position = saturate(now->position + move, SAT63);
    push_delta(merge + 16, account, sell, 0, move);
    share_release(ins->security, 0, 0, shift, merge);
    count(12, 1, merge + 9);
}

/* Execution reports */
static void apply_report(const input_t *in)
{
    const uint64_t *beat = in->msg.beat;
    int type = (int)(beat[0] & 0xFF);
    int request = (int)((beat[0] >> 8) & 0xFF);
    uint32_t price = (uint32_t)beat[1];
    uint32_t qty = (uint32_t)(beat[1] >> 32);
    long long merge = in->cycle;

    if (type == 0x26) {
        apply_outside(in);
        return;
    }

    entry_t *e = lookup(beat[2]);

    if (!e) {
        count(4, 1, merge + 9);
        return;
    }
    if (e->group) {
        apply_group_report(in, e);
        return;
    }

    int expected = 0;
    switch (type) {
    case 0x20:
        expected = !e->live;
        break;
    case 0x21:
    case 0x22:
    case 0x23:
        expected = 1;
        break;
    case 0x24:
        expected = e->replace_pending;
        break;
    case 0x25:
        expected = request == 1 ? !e->live : request == 2 ? e->cancel_pending : e->replace_pending;
        break;
    }
    if (!expected) {
        count(5, 1, merge + 9);
        return;
    }

    i128 before = reservation(e);
    i128 shares_before = share_reservation(e);
    int refs_before[STP_SLOTS], refs_after[STP_SLOTS];
    stp_refs(e, refs_before);
    i128 move = 0;
    int closes = 0;

    switch (type) {
    case 0x20:
        e->live = 1;
        break;
    case 0x21:
        e->ql = e->ql > qty ? e->ql - qty : 0;
        if (e->replace_pending)
            e->qp = e->qp > qty ? e->qp - qty : 0;
        e->live = 1;
        move = (i128)qty * price * e->tick;
        break;
    case 0x22:
        move = (i128)qty * price * e->tick;
        closes = 1;
        break;
    case 0x23:
        closes = 1;
        break;
    case 0x24:
        e->ql = e->qp;
        e->ul = e->up;
        e->replace_pending = 0;
        e->qp = e->up = 0;
        e->live = 1;
        e->live_held = e->pending_held;
        e->live_slot = e->pending_slot;
        e->pending_held = 0;
        break;
    case 0x25:
        if (request == 1) {
            closes = 1;
        } else if (request == 2) {
            e->cancel_pending = 0;
        } else {
            e->replace_pending = 0;
            e->qp = e->up = 0;
            e->pending_held = 0;
        }
        break;
    }

    i128 after = closes ? 0 : reservation(e);
    i128 release = before - after;
    if (e->sell)
        move = -move;

    exposure_t *now = &model.exposure_now[e->account];
    if (e->sell)
        now->open_sell -= release;
    else
        now->open_buy -= release;
    now->position = saturate(now->position + move, SAT63);

    push_delta(merge + 16, e->account, e->sell, release, move);

    /* Shares on the recorded security */
    i128 shares = shares_before - (closes ? 0 : (i128)share_reservation(e));
    i128 shift = (type == 0x21 || type == 0x22) ? (i128)qty : 0;
    if (e->sell)
        share_release(e->security, 0, shares, -shift, merge);
    else
        share_release(e->security, shares, 0, shift, merge);

    /* Both terms lie in the row of the entry's instrument */
    if (closes)
        memset(refs_after, 0, sizeof(refs_after));
    else
        stp_refs(e, refs_after);
    for (int k = 0; k < STP_SLOTS; k++)
        stp_remove(e->instrument, k, refs_before[k] - refs_after[k], merge);

    e->last_applied = merge + 9;
    if (closes)
        e->used = 0;
    count(2, 1, merge + 9);
}

/* Order checks */
/* A unit taking tokens conforms when TAT + (tokens - 1) * T <= t + B */
static int throttle_ok(uint32_t interval, uint32_t burst, uint64_t tat, uint64_t t, int tokens)
{
    return interval == 0 || (u128)t + burst >= (u128)tat + (u128)(tokens - 1) * interval;
}

static void throttle_take(uint32_t interval, uint64_t *tat, uint64_t t, int tokens)
{
    if (interval != 0)
        *tat = (*tat > t ? *tat : t) + (uint64_t)tokens * interval;
}

static int check_order(const input_t *in, long long commit, entry_t **target_out, i128 *amount_out, uint64_t *unit_out,
                       int *stp_slot_out)
{
    const uint64_t *beat = in->msg.beat;
    int type = (int)(beat[0] & 0xFF);
    int sell = (int)((beat[0] >> 8) & 1);
    int session = (int)((beat[0] >> 16) & 0xFF);
    int account = (int)((beat[0] >> 32) & 0xFFFF);
    int instrument = (int)(beat[0] >> 48);
    uint32_t price = (uint32_t)beat[1];
    uint32_t qty = (uint32_t)(beat[1] >> 32);
    uint64_t id = beat[2];
    int is_new = type == 1, is_cancel = type == 2, is_replace = type == 3;

    catch_up_issue(in->cycle);
    catch_up_instrument_order(in->arrival);
    catch_up_security(in->arrival);
    catch_up_band(in->arrival);
    catch_up_plan(in->arrival);
    int killed = kill_at(in->arrival) || in->kill_in;

    if (!well_shaped(&in->msg))
        return 1;
    if (!(is_new || is_cancel || is_replace) || session >= model.cfg.sessions || account >= model.cfg.accounts ||
        instrument >= model.cfg.instruments || (!is_cancel && (price == 0 || qty == 0)))
        return 2;

    entry_t *target = NULL;
    if (is_cancel) {
        target = lookup(id);
        *target_out = target;
        if (!target)
            return 7;
        if (target->cancel_pending)
            return 9;
        return 0;
    }

    const instrument_t *ins = &model.instrument_order[instrument];
    if (killed)
        return 3;
    if (!ins->valid)
        return 4;
    if (ins->restricted)
        return 5;
    if (is_new && lookup(id))
        return 6;
    if (is_replace) {
        target = lookup(id);
        *target_out = target;
        if (!target)
            return 7;

        /* A group target skips MISMATCH, PENDING, BUSY and exposure. Its throttle check takes one token. */
        if (target->group) {
            const band_t *band = &model.band[instrument];
            if (!band->valid || price < band->low || price > band->high)
                return 11;
            if (qty > ins->max_qty)
                return 12;
            i128 notional = (i128)price * ins->tick * qty;
            if (notional > SAT63 || notional > (i128)ins->max_notional)
                return 13;
            uint64_t t = (uint64_t)in->time_ns;
            if (!throttle_ok(model.session[session].interval, model.session[session].burst,
                             model.session_tat[session], t, 1))
                return 14;
            if (!throttle_ok(model.account[account].interval, model.account[account].burst,
                             model.account_tat[account], t, 1))
                return 15;
            return 23;
        }
        if (target->sell != sell || target->account != account || target->instrument != instrument ||
            target->security != ins->security)
            return 8;
        if (target->cancel_pending || target->replace_pending)
            return 9;
        if (target->last_applied >= commit - 8)
            return 10;
    }

    const band_t *band = &model.band[instrument];
    if (!band->valid || price < band->low || price > band->high)
        return 11;
    if (qty > ins->max_qty)
        return 12;
    uint64_t unit = (uint64_t)price * ins->tick;
    i128 notional = (i128)unit * qty;
    if (notional > SAT63 || notional > (i128)ins->max_notional)
        return 13;
    *unit_out = unit;

    uint64_t t = (uint64_t)in->time_ns;
    if (!throttle_ok(model.session[session].interval, model.session[session].burst, model.session_tat[session], t, 1))
        return 14;
    if (!throttle_ok(model.account[account].interval, model.account[account].burst, model.account_tat[account], t, 1))
        return 15;

    i128 d = notional;
    if (is_replace) {
        entry_t probe = *target;
        probe.replace_pending = 1;
        probe.qp = qty;
        probe.up = unit;
        i128 r_old = reservation(target);
        i128 r_new = reservation(&probe);
        d = r_new > r_old ? r_new - r_old : 0;
    }
    *amount_out = d;
    if (d > 0) {
        const account_t *acc = &model.account[account];
        const exposure_t *e = &model.exposure_seen[account];
        if (!sell) {
            if (e->open_buy + d > (i128)acc->max_open_buy)
                return 16;
            if (e->position + e->open_buy + d > (i128)acc->max_long)
                return 18;
        } else {
            if (e->open_sell + d > (i128)acc->max_open_sell)
                return 17;
            if (e->open_sell - e->position + d > (i128)acc->max_short)
                return 19;
        }
    }

    if (is_new && !free_slot(id))
        return 20;

    /* Shares next, a replace only on what it adds to Ql */
    const security_t *limits = &model.security_limits[ins->security];
    int share = 0;
    if (is_new)
        share = share_check(limits, ins->security, sell, qty);
    else if (qty > target->ql)
        share = share_check(limits, ins->security, sell, (i128)qty - target->ql);
    if (share)
        return share;

    int plan = plan_check(&model.plan[instrument], ins->plan_required, sell, price);
    if (plan)
        return plan;
    return stp_check(account, instrument, sell, price, stp_slot_out);
}

static void emit_message(const input_t *in, const msg_t *msg, long long message_arrival, int index, int outcomes,
                         int stream, int reason)
{
    output_t *o = (output_t *)fifo_push(&model.outputs[in->lane & 3][stream]);
    memcpy(o->beat, msg->beat, sizeof(o->beat));
    o->arrival = in->arrival + 4LL * index;
    o->unit_arrival = in->arrival;
    o->message_arrival = message_arrival;
    o->index = index;
    o->outcomes = outcomes;
    if (stream == 1) {
        uint64_t type = o->beat[0] & 0xFF;
        uint64_t code = (type >= 1 && type <= 4) ? (0x80 | type) : 0x80;
        o->beat[0] = (o->beat[0] & ~0xFF0000FFULL) | code | ((uint64_t)reason << 24);
    }
}

static void emit(const input_t *in, int stream, int reason)
{
    emit_message(in, &in->msg, in->arrival, 0, 1, stream, reason);
}

/* Outcome i of a unit leaves from A + 20 + 4i */
static void emit_unit(const input_t *in, int stream, int reason)
{
    for (int i = 0; i < in->parts; i++)
        emit_message(in, &in->part[i].msg, in->part[i].arrival, i, in->parts, stream, reason);
}

static void commit_order(const input_t *in, long long commit)
{
    entry_t *target = NULL;
    i128 amount = 0;
    uint64_t unit = 0;
    int stp_slot = -1;
    int reason = check_order(in, commit, &target, &amount, &unit, &stp_slot);

    if (reason) {
        count(1, 1, commit);
        count(32 + reason, 1, commit);
        emit(in, 1, reason);
        return;
    }

    const uint64_t *beat = in->msg.beat;
    int type = (int)(beat[0] & 0xFF);
    int sell = (int)((beat[0] >> 8) & 1);
    int session = (int)((beat[0] >> 16) & 0xFF);
    int account = (int)((beat[0] >> 32) & 0xFFFF);
    int instrument = (int)(beat[0] >> 48);
    uint32_t price = (uint32_t)beat[1];
    uint32_t qty = (uint32_t)(beat[1] >> 32);
    stp_tag_t tag = {model.account[account].stp_group, sell, price};

    if (type == 2) {
        target->cancel_pending = 1;
    } else {
        if (type == 1) {
            entry_t *e = free_slot(beat[2]);
            memset(e, 0, sizeof(*e));
            e->used = 1;
            e->id = beat[2];
            e->sell = sell;
            e->account = account;
            e->instrument = instrument;
            e->tick = model.instrument_order[instrument].tick;
            e->security = model.instrument_order[instrument].security;
            e->ql = qty;
            e->ul = unit;

            /* Opening counts as an applied report, so a replace within eight cycles is BUSY */
            e->last_applied = commit;
            share_reserve(e->security, sell, qty, commit);
            e->live_held = stp_slot >= 0;
            e->live_slot = stp_slot;
        } else {
            share_reserve(target->security, sell, qty > target->ql ? (i128)qty - target->ql : 0, commit);
            target->replace_pending = 1;
            target->qp = qty;
            target->up = unit;
            target->pending_held = stp_slot >= 0;
            target->pending_slot = stp_slot;
        }
        if (stp_slot >= 0)
            stp_take(instrument, stp_slot, &tag, commit);

        exposure_t *sides[2] = {&model.exposure_now[account], &model.exposure_seen[account]};
        for (int i = 0; i < 2; i++) {
            if (sell)
                sides[i]->open_sell += amount;
            else
                sides[i]->open_buy += amount;
        }

        uint64_t t = (uint64_t)in->time_ns;
        throttle_take(model.session[session].interval, &model.session_tat[session], t, 1);
        throttle_take(model.account[account].interval, &model.account_tat[account], t, 1);
    }

    count(0, 1, commit);
    emit(in, 0, 0);
}

/* Group checks at the commit */
static int check_group(const input_t *in, long long commit, i128 total[2], int stp_slot[4])
{
    const part_t *last = &in->part[in->parts - 1];
    const uint64_t *beat = last->msg.beat;
    int n = in->parts;
    int session = (int)((beat[0] >> 16) & 0xFF);
    int account = (int)((beat[0] >> 32) & 0xFFFF);
    uint64_t id = beat[2];
    int reason = 0;

    catch_up_issue(in->cycle);

    /* Lowest lane reason among the legs */
    for (int i = 0; i < n; i++)
        if (in->part[i].reason && (!reason || in->part[i].reason < reason))
            reason = in->part[i].reason;

    /* Plan reasons lose to every group check, so hold them back to the end */
    int plan = 0;
    if (reason >= HALTED) {
        plan = reason;
        reason = 0;
    }

    /* Lane reasons above DUPLICATE still lose to it */
    if ((!reason || reason > 6) && lookup(id))
        return 6;
    if (reason)
        return reason;

    int has[2] = {0, 0};
    total[0] = total[1] = 0;
    for (int i = 0; i < n; i++) {
        has[in->part[i].sell] = 1;
        total[in->part[i].sell] += in->part[i].notional;
    }
    if (total[0] > SAT63 || total[1] > SAT63)
        return 13;

    uint64_t t = (uint64_t)in->time_ns;
    if (!throttle_ok(model.session[session].interval, model.session[session].burst, model.session_tat[session], t, n))
        return 14;
    if (!throttle_ok(model.account[account].interval, model.account[account].burst, model.account_tat[account], t, n))
        return 15;

    /* Both sides in one commit, the lowest failing code wins. A side with a leg is checked even when its total
       is zero (tick size 0), as the Exposure section reads, unlike a single new order of zero notional. */
    const account_t *acc = &model.account[account];
    const exposure_t *e = &model.exposure_seen[account];
    int fails = 0;
    if (has[0] && e->open_buy + total[0] > (i128)acc->max_open_buy)
        fails = 16;
    else if (has[1] && e->open_sell + total[1] > (i128)acc->max_open_sell)
        fails = 17;
    else if (has[0] && e->position + e->open_buy + total[0] > (i128)acc->max_long)
        fails = 18;
    else if (has[1] && e->open_sell - e->position + total[1] > (i128)acc->max_short)
        fails = 19;
    if (fails)
        return fails;

    if (!free_slot(id))
        return 20;
    if (leg_free_at(commit) <= 0)
        return 22;

    /* Each leg on the group's total for its security and side, against the limits it read */
    int long_fails = 0, short_fails = 0;
    for (int k = 0; k < n; k++) {
        const part_t *p = &in->part[k];
        i128 amount = 0;
        for (int j = 0; j < n; j++)
            if (in->part[j].security == p->security && in->part[j].sell == p->sell)
                amount += in->part[j].qty;
        int fails = share_check(&p->limits, p->security, p->sell, amount);
        long_fails |= fails == POSITION_LONG;
        short_fails |= fails == POSITION_SHORT;
    }
    if (long_fails)
        return POSITION_LONG;
    if (short_fails)
        return POSITION_SHORT;
    if (plan)
        return plan;
    return stp_check_group(in, account, stp_slot);
}

static void commit_group(const input_t *in, long long commit)
{
    i128 total[2] = {0, 0};
    int stp_slot[4] = {-1, -1, -1, -1};
    int n = in->parts;
    int reason = check_group(in, commit, total, stp_slot);

    if (reason) {
        count(1, n, commit);
        count(32 + reason, n, commit);
        count(9, 1, commit);
        emit_unit(in, 1, reason);
        return;
    }

    const uint64_t *beat = in->part[n - 1].msg.beat;
    int session = (int)((beat[0] >> 16) & 0xFF);
    int account = (int)((beat[0] >> 32) & 0xFFFF);

    /* Entry and leg record */
    entry_t *e = free_slot(beat[2]);
    memset(e, 0, sizeof(*e));
    e->used = 1;
    e->id = beat[2];
    e->account = account;
    e->group = 1;
    e->record = model.leg_stack[--model.leg_stack_top];
    e->last_applied = commit;
    leg_record_t *g = &model.legs[e->record];
    memset(g, 0, sizeof(*g));
    g->n = n;
    for (int i = 0; i < n; i++) {
        g->sell[i] = in->part[i].sell;
        g->tick[i] = in->part[i].tick;
        g->unit[i] = in->part[i].unit;
        g->qty[i] = in->part[i].qty;
        g->security[i] = in->part[i].security;
        share_reserve(in->part[i].security, in->part[i].sell, in->part[i].qty, commit);

        /* Leg i takes its slot in bank i */
        g->instrument[i] = (int)(in->part[i].msg.beat[0] >> 48);
        g->stp_held[i] = stp_slot[i] >= 0;
        g->stp_slot[i] = stp_slot[i];
        if (stp_slot[i] >= 0) {
            stp_tag_t tag = {model.account[account].stp_group, in->part[i].sell, (uint32_t)in->part[i].msg.beat[1]};
            stp_take(g->instrument[i], stp_slot[i], &tag, commit);
        }
    }
    push_cycle(&model.leg_takes, commit);

    /* Both reservations and n tokens */
    exposure_t *sides[2] = {&model.exposure_now[account], &model.exposure_seen[account]};
    for (int i = 0; i < 2; i++) {
        sides[i]->open_buy += total[0];
        sides[i]->open_sell += total[1];
    }
    uint64_t t = (uint64_t)in->time_ns;
    throttle_take(model.session[session].interval, &model.session_tat[session], t, n);
    throttle_take(model.account[account].interval, &model.account_tat[account], t, n);

    count(0, n, commit);
    count(8, 1, commit);
    emit_unit(in, 0, 0);
}

/* Broken-sequence and timeout units change no state. GRP_REJECTED counts only complete groups. */
static void commit_broken(const input_t *in, long long commit)
{
    count(1, in->parts, commit);
    count(32 + LEG_SEQUENCE, in->parts, commit);
    count(10, 1, commit);
    if (in->kind == UNIT_TIMEOUT)
        count(11, 1, commit);
    emit_unit(in, 1, LEG_SEQUENCE);
}

static void commit_unit(const input_t *in, long long commit)
{
    /* Move the arrival views on, so that bands pending behind a run of groups do not pile up */
    if (in->kind != UNIT_SINGLE) {
        catch_up_instrument_order(in->arrival);
        catch_up_security(in->arrival);
        catch_up_band(in->arrival);
        catch_up_plan(in->arrival);
        kill_at(in->arrival);
    }

    if (in->kind == UNIT_GROUP)
        commit_group(in, commit);
    else if (in->kind == UNIT_SINGLE)
        commit_order(in, commit);
    else
        commit_broken(in, commit);
}

/* Commit orders and reports in cycle order, the report first */
static void run_commits(long long until)
{
    for (;;) {
        input_t *order = (input_t *)fifo_peek(&model.orders);
        input_t *report = (input_t *)fifo_peek(&model.reports);
        long long order_commit = order ? order->cycle + 9 : LLONG_MAX;
        long long report_commit = report ? report->cycle + 9 : LLONG_MAX;

        if (report && report_commit <= until && report_commit <= order_commit) {
            apply_report(report);
            fifo_pop(&model.reports);
        } else if (order && order_commit <= until) {
            commit_unit(order, order_commit);
            fifo_pop(&model.orders);
        } else {
            break;
        }
    }
}

/* Turn arrivals into the serial streams */
static void merge_arrivals(fifo_t *arrivals, fifo_t *stream, long long *last, long long until)
{
    input_t *in;
    while ((in = (input_t *)fifo_peek(arrivals)) && in->arrival <= until) {
        long long cycle = in->arrival + 2;
        if (cycle < *last + 1)
            cycle = *last + 1;
        *last = cycle;
        in->cycle = cycle;
        *(input_t *)fifo_push(stream) = *in;
        fifo_pop(arrivals);
    }
}

/* State in force at a leg's own arrival, read without moving the views. The views stand at the arrival
   of the last committed unit, which is always earlier than a leg that arrives now. */
static instrument_t instrument_at(int index, long long cycle)
{
    instrument_t rec = model.instrument_order[index];
    const view_t *v = &model.instrument_order_view;
    for (size_t i = v->next; i < fifo_count(v->history); i++) {
        const commit_t *c = (const commit_t *)fifo_at(v->history, i);
        if (c->effective > cycle)
            break;
        if (c->index == index)
            rec = c->rec.instrument;
    }
    return rec;
}

static security_t limits_at(int security, long long cycle)
{
    security_t rec = model.security_limits[security];
    const view_t *v = &model.security_view;
    for (size_t i = v->next; i < fifo_count(v->history); i++) {
        const commit_t *c = (const commit_t *)fifo_at(v->history, i);
        if (c->effective > cycle)
            break;
        if (c->index == security)
            rec = c->rec.security;
    }
    return rec;
}

static int kill_state_at(long long cycle)
{
    int kill = model.kill;
    const view_t *v = &model.kill_view;
    for (size_t i = v->next; i < fifo_count(v->history); i++) {
        const commit_t *c = (const commit_t *)fifo_at(v->history, i);
        if (c->effective > cycle)
            break;
        kill = c->rec.kill;
    }
    return kill;
}

static band_t band_at(int instrument, long long cycle)
{
    band_t band = model.band[instrument];
    for (size_t i = 0; i < fifo_count(&model.band_pending); i++) {
        const band_t *b = (const band_t *)fifo_at(&model.band_pending, i);
        if (b->effective > cycle)
            break;
        if (b->instrument == instrument)
            band = *b;
    }
    return band;
}

static plan_t plan_at(int instrument, long long cycle)
{
    plan_t plan = model.plan[instrument];
    for (size_t i = 0; i < fifo_count(&model.plan_pending); i++) {
        const plan_t *p = (const plan_t *)fifo_at(&model.plan_pending, i);
        if (p->effective > cycle)
            break;
        if (p->instrument == instrument)
            plan = *p;
    }
    return plan;
}

/* Lane checks of a leg at its own arrival */
static void check_leg(part_t *p)
{
    const uint64_t *beat = p->msg.beat;
    int session = (int)((beat[0] >> 16) & 0xFF);
    int account = (int)((beat[0] >> 32) & 0xFFFF);
    int instrument = (int)(beat[0] >> 48);
    uint32_t price = (uint32_t)beat[1];

    p->sell = (int)((beat[0] >> 8) & 1);
    p->qty = (uint32_t)(beat[1] >> 32);
    p->reason = 0;
    if (!well_shaped(&p->msg)) {
        p->reason = 1;
        return;
    }
    if (session >= model.cfg.sessions || account >= model.cfg.accounts || instrument >= model.cfg.instruments ||
        price == 0 || p->qty == 0) {
        p->reason = 2;
        return;
    }

    instrument_t ins = instrument_at(instrument, p->arrival);
    band_t band = band_at(instrument, p->arrival);
    plan_t plan = plan_at(instrument, p->arrival);
    p->tick = ins.tick;
    p->security = ins.security;
    p->limits = limits_at(ins.security, p->arrival);
    p->unit = (uint64_t)price * ins.tick;
    p->notional = (i128)p->unit * p->qty;
    if (kill_state_at(p->arrival) || p->kill_in)
        p->reason = 3;
    else if (!ins.valid)
        p->reason = 4;
    else if (ins.restricted)
        p->reason = 5;
    else if (!band.valid || price < band.low || price > band.high)
        p->reason = 11;
    else if (p->qty > ins.max_qty)
        p->reason = 12;
    else if (p->notional > SAT63 || p->notional > (i128)ins.max_notional)
        p->reason = 13;
    else
        p->reason = plan_check(&plan, ins.plan_required, p->sell, price);
}

/* Lane sequence */
static uint32_t leg_timeout_at(long long cycle)
{
    uint32_t value = 0x400;
    for (size_t i = fifo_count(&model.timeout_history); i > 0; i--) {
        const commit_t *c = (const commit_t *)fifo_at(&model.timeout_history, i - 1);
        if (c->effective <= cycle) {
            value = c->rec.timeout;
            break;
        }
    }
    return value < 4 ? 4 : value;
}

/* Without any ready sample the lane is taken as ready in every cycle */
static int lane_ready(int lane, long long cycle)
{
    if (!model.ready_mode)
        return 1;
    int slot = (int)(cycle & (READY_RING - 1));
    return model.ready_stamp[lane][slot] == cycle && model.ready_bit[lane][slot];
}

static input_t *unit_insert(int lane, long long arrival, int kind, const part_t *parts, int count)
{
    input_t *in = arrival_insert(&model.order_arrivals, arrival, lane);
    in->kind = kind;
    in->parts = count;
    for (int i = 0; i < count; i++)
        in->part[i] = parts[i];
    in->msg = parts[count - 1].msg;
    in->time_ns = parts[count - 1].time_ns;
    in->kill_in = parts[count - 1].kill_in;
    return in;
}

static void lane_close(int lane, long long arrival, int pace)
{
    lane_t *ln = &model.lane[lane];
    interval_t *open = (interval_t *)fifo_push(&model.open_intervals[lane]);
    open->from = ln->open_from;
    open->to = arrival;
    ln->open = 0;
    ln->held = 0;
    ln->last_arrival = arrival;
    ln->pace = pace;
    ln->settled = arrival;
}

/* Decide timeouts on a lane for every cycle up to until */
static void lane_settle(int lane, long long until)
{
    lane_t *ln = &model.lane[lane];
    if (!ln->open) {
        if (until > ln->settled)
            ln->settled = until;
        return;
    }
    for (long long c = ln->settled + 1; c <= until; c++) {
        ln->settled = c;
        if (c <= ln->held_at || !lane_ready(lane, c))
            continue;
        ln->count++;

        /* A tlast in this cycle arrived already and moved held_at or closed the group */
        if (ln->count >= (int)leg_timeout_at(c)) {
            unit_insert(lane, c, UNIT_TIMEOUT, ln->part, ln->held);
            lane_close(lane, c, ln->held);
            if (until > ln->settled)
                ln->settled = until;
            return;
        }
    }
}

static void settle_all(long long until)
{
    for (int lane = 0; lane < 4; lane++)
        lane_settle(lane, until);
}

/* Classify an arrival by the lane sequence table */
static void lane_arrival(int lane, const part_t *arrived)
{
    lane_t *ln = &model.lane[lane];
    part_t p = *arrived;
    const uint64_t *beat = p.msg.beat;
    int type = (int)(beat[0] & 0xFF);
    int index = (int)((beat[0] >> 9) & 3);
    int count = (int)((beat[0] >> 11) & 7);
    int session = (int)((beat[0] >> 16) & 0xFF);
    int account = (int)((beat[0] >> 32) & 0xFFFF);
    uint64_t id = beat[2];
    long long a = p.arrival;

    if (!ln->open) {
        if (type == 4 && index == 0 && count >= 2 && count <= 4) {
            check_leg(&p);
            ln->open = 1;
            ln->n = count;
            ln->session = session;
            ln->account = account;
            ln->id = id;
            ln->part[0] = p;
            ln->held = 1;
            ln->held_at = a;
            ln->count = 0;
            ln->settled = a;
            ln->open_from = a + 1;
            ln->last_arrival = a;
            ln->pace = 1;
            return;
        }

        /* A stray leg is taken as a broken-sequence unit with no held legs, so it counts in GRP_BROKEN.
           The Units table names no other unit that rejects with LEG_SEQUENCE. */
        input_t *in = unit_insert(lane, a, type == 4 && index != 0 ? UNIT_BROKEN : UNIT_SINGLE, &p, 1);
        if (in->kind == UNIT_SINGLE)
            in->parts = 0;
        ln->last_arrival = a;
        ln->pace = 1;
        return;
    }

    if (type == 4 && index == ln->held && count == ln->n && session == ln->session && account == ln->account &&
        id == ln->id) {
        check_leg(&p);
        ln->part[ln->held] = p;
        if (index < ln->n - 1) {
            ln->held++;
            ln->held_at = a;
            ln->count = 0;
            ln->settled = a;
            ln->last_arrival = a;
            ln->pace = 1;
            return;
        }
        unit_insert(lane, a, UNIT_GROUP, ln->part, ln->n);
        lane_close(lane, a, ln->n);
        return;
    }

    part_t parts[4];
    for (int i = 0; i < ln->held; i++)
        parts[i] = ln->part[i];
    parts[ln->held] = p;
    int held = ln->held;
    unit_insert(lane, a, UNIT_BROKEN, parts, held + 1);
    lane_close(lane, a, held + 1);
}

/* Public interface */
void mrg_model_init(int build)
{
    model.cfg = build ? build_large : build_small;

    fifo_t *fifos[] = {&model.order_arrivals, &model.report_arrivals, &model.md_arrivals, &model.orders,
                       &model.reports, &model.md};
    for (size_t i = 0; i < sizeof(fifos) / sizeof(fifos[0]); i++)
        fifo_init(fifos[i], sizeof(input_t));
    fifo_t *histories[] = {&model.instrument_history, &model.account_history, &model.class_history,
                           &model.session_history, &model.kill_history, &model.security_history};
    for (size_t i = 0; i < sizeof(histories) / sizeof(histories[0]); i++)
        fifo_init(histories[i], sizeof(commit_t));
    fifo_init(&model.sweep_starts, sizeof(long long));
    fifo_init(&model.band_pending, sizeof(band_t));
    fifo_init(&model.band_writes, sizeof(band_t));
    fifo_init(&model.plan_pending, sizeof(plan_t));
    fifo_init(&model.plan_writes, sizeof(plan_t));
    fifo_init(&model.exposure_deltas, sizeof(exposure_delta_t));
    for (int lane = 0; lane < 4; lane++)
        for (int stream = 0; stream < 2; stream++)
            fifo_init(&model.outputs[lane][stream], sizeof(output_t));
    fifo_init(&model.timeout_history, sizeof(commit_t));
    fifo_init(&model.leg_takes, sizeof(long long));
    fifo_init(&model.leg_frees, sizeof(long long));
    fifo_init(&model.counts, sizeof(count_t));
    fifo_init(&model.share_deltas, sizeof(share_delta_t));
    fifo_init(&model.share_changes, sizeof(share_change_t));
    fifo_init(&model.share_reads, sizeof(share_read_t));
    fifo_init(&model.stp_deltas, sizeof(stp_delta_t));
    fifo_init(&model.stp_changes, sizeof(stp_change_t));
    fifo_init(&model.stp_reads, sizeof(share_read_t));

    /* Lanes idle, every leg record free, no ready sample */
    for (int lane = 0; lane < 4; lane++) {
        fifo_init(&model.open_intervals[lane], sizeof(interval_t));
        memset(&model.lane[lane], 0, sizeof(lane_t));
        model.lane[lane].last_arrival = NEVER;
        model.lane[lane].settled = NEVER;
        model.lane[lane].pace = 1;
    }
    model.ready_mode = 0;
    memset(model.ready_stamp, 0xFF, sizeof(model.ready_stamp));

    view_t *views[] = {&model.instrument_order_view, &model.instrument_md_view, &model.class_md_view,
                       &model.account_view,          &model.session_view,     &model.kill_view,
                       &model.security_view,         &model.instrument_report_view};
    fifo_t *sources[] = {&model.instrument_history, &model.instrument_history, &model.class_history,
                         &model.account_history,    &model.session_history,    &model.kill_history,
                         &model.security_history,   &model.instrument_history};
    for (size_t i = 0; i < sizeof(views) / sizeof(views[0]); i++) {
        views[i]->history = sources[i];
        views[i]->next = 0;
    }

    int n = model.cfg.instruments;
    free(model.instrument_order);
    free(model.instrument_md);
    free(model.account);
    free(model.session);
    free(model.vol);
    free(model.band);
    free(model.status);
    free(model.plan);
    free(model.table);
    free(model.exposure_now);
    free(model.exposure_seen);
    free(model.session_tat);
    free(model.account_tat);
    free(model.legs);
    free(model.leg_stack);
    free(model.security_limits);
    free(model.instrument_report);
    free(model.shares_now);
    free(model.shares_seen);
    free(model.stp);
    model.stp = (stp_level_t *)calloc((size_t)n * STP_SLOTS, sizeof(stp_level_t));
    if (!model.stp)
        abort();
    model.security_limits = (security_t *)calloc(model.cfg.securities, sizeof(security_t));
    model.instrument_report = (instrument_t *)calloc(n, sizeof(instrument_t));
    model.shares_now = (exposure_t *)calloc(model.cfg.securities, sizeof(exposure_t));
    model.shares_seen = (exposure_t *)calloc(model.cfg.securities, sizeof(exposure_t));
    if (!model.security_limits || !model.instrument_report || !model.shares_now || !model.shares_seen)
        abort();
    model.legs = (leg_record_t *)calloc(model.cfg.leg_records, sizeof(leg_record_t));
    model.leg_stack = (int *)calloc(model.cfg.leg_records, sizeof(int));
    if (!model.legs || !model.leg_stack)
        abort();
    for (int i = 0; i < model.cfg.leg_records; i++)
        model.leg_stack[i] = model.cfg.leg_records - 1 - i;
    model.leg_stack_top = model.cfg.leg_records;
    model.instrument_order = (instrument_t *)calloc(n, sizeof(instrument_t));
    model.instrument_md = (instrument_t *)calloc(n, sizeof(instrument_t));
    model.account = (account_t *)calloc(model.cfg.accounts, sizeof(account_t));
    model.session = (session_t *)calloc(model.cfg.sessions, sizeof(session_t));
    model.vol = (vol_t *)calloc(n, sizeof(vol_t));
    model.band = (band_t *)calloc(n, sizeof(band_t));
    model.status = (status_t *)calloc(n, sizeof(status_t));
    model.plan = (plan_t *)calloc(n, sizeof(plan_t));
    model.table = (entry_t *)calloc((size_t)16 * model.cfg.sets, sizeof(entry_t));
    model.exposure_now = (exposure_t *)calloc(model.cfg.accounts, sizeof(exposure_t));
    model.exposure_seen = (exposure_t *)calloc(model.cfg.accounts, sizeof(exposure_t));
    model.session_tat = (uint64_t *)calloc(model.cfg.sessions, sizeof(uint64_t));
    model.account_tat = (uint64_t *)calloc(model.cfg.accounts, sizeof(uint64_t));
    if (!model.instrument_order || !model.instrument_md || !model.account || !model.session || !model.vol ||
        !model.band || !model.status || !model.plan || !model.table || !model.exposure_now || !model.exposure_seen ||
        !model.session_tat || !model.account_tat)
        abort();

    memset(model.cls, 0, sizeof(model.cls));
    model.kill = 0;
    memset(&model.stage_instrument, 0, sizeof(model.stage_instrument));
    memset(&model.stage_account, 0, sizeof(model.stage_account));
    memset(&model.stage_class, 0, sizeof(model.stage_class));
    memset(&model.stage_session, 0, sizeof(model.stage_session));
    memset(&model.stage_security, 0, sizeof(model.stage_security));
    model.stage_instrument_index = model.stage_account_index = 0;
    model.stage_class_index = model.stage_session_index = 0;
    model.stage_security_index = 0;
    memset(model.snapshot, 0, sizeof(model.snapshot));
    memset(model.stp_snapshot, 0, sizeof(model.stp_snapshot));
    model.stp_index = 0;
    model.committed_until = NEVER;
    model.last_issue = model.last_report_merge = model.last_md_merge = NEVER;
    model.sweep_cycle = NEVER;
    model.sweep_position = 0;
    model.sweep_remaining = 0;
    memset(model.counters, 0, sizeof(model.counters));
    model.ready = 1;
}

static void ensure_ready(void)
{
    if (!model.ready)
        mrg_model_init(0);
}

void mrg_model_order(int lane, long long cycle, const svBitVecVal *beats, int nbeats, int keep_ok, long long time_ns,
                     int kill_in)
{
    ensure_ready();
    lane &= 3;
    lane_settle(lane, cycle - 1);

    /* Bring the bands of a leg's arrival up to date */
    merge_arrivals(&model.md_arrivals, &model.md, &model.last_md_merge, cycle - 3);
    run_md(cycle - 1);

    part_t p;
    memset(&p, 0, sizeof(p));
    load_msg(&p.msg, beats, nbeats, keep_ok);
    p.arrival = cycle;
    p.time_ns = (uint64_t)time_ns;
    p.kill_in = kill_in != 0;
    lane_arrival(lane, &p);
}

void mrg_model_order_ready(long long cycle, int ready_mask)
{
    ensure_ready();
    model.ready_mode = 1;
    int slot = (int)(cycle & (READY_RING - 1));
    for (int lane = 0; lane < 4; lane++) {
        model.ready_stamp[lane][slot] = cycle;
        model.ready_bit[lane][slot] = (ready_mask >> lane) & 1;
    }
}

long long mrg_model_order_hold(int lane, long long cycle)
{
    ensure_ready();
    lane &= 3;
    lane_settle(lane, cycle - 1);
    return model.lane[lane].last_arrival + 4LL * model.lane[lane].pace;
}

int mrg_model_group_open(long long cycle)
{
    ensure_ready();
    for (int lane = 0; lane < 4; lane++) {
        const lane_t *ln = &model.lane[lane];
        if (ln->open && ln->open_from <= cycle)
            return 1;
        const fifo_t *f = &model.open_intervals[lane];
        size_t lo = 0, hi = fifo_count(f);
        while (lo < hi) {
            size_t mid = (lo + hi) / 2;
            if (((const interval_t *)fifo_at(f, mid))->to < cycle)
                lo = mid + 1;
            else
                hi = mid;
        }
        if (lo < fifo_count(f) && ((const interval_t *)fifo_at(f, lo))->from <= cycle)
            return 1;
    }
    return 0;
}

int mrg_model_leg_free(long long cycle)
{
    ensure_ready();
    return (int)leg_free_at(cycle);
}

int mrg_model_expect_info(int lane, int stream, long long *unit_arrival, long long *message_arrival, int *index,
                          int *outcomes)
{
    ensure_ready();
    if (lane < 0 || lane > 3 || stream < 0 || stream > 1)
        return 0;
    const output_t *o = (const output_t *)fifo_peek(&model.outputs[lane][stream]);
    if (!o)
        return 0;
    *unit_arrival = o->unit_arrival;
    *message_arrival = o->message_arrival;
    *index = o->index;
    *outcomes = o->outcomes;
    return 1;
}

void mrg_model_report(int lane, long long cycle, const svBitVecVal *beats, int nbeats, int keep_ok)
{
    ensure_ready();
    msg_t m;
    load_msg(&m, beats, nbeats, keep_ok);
    int type = (int)(m.beat[0] & 0xFF);
    int request = (int)((m.beat[0] >> 8) & 0xFF);
    int fill = type == 0x21 || type == 0x22;
    int outside = type == 0x26;
    int account = (int)((m.beat[0] >> 32) & 0xFFFF);
    int instrument = (int)(m.beat[0] >> 48);
    uint32_t price = (uint32_t)m.beat[1];
    uint32_t qty = (uint32_t)(m.beat[1] >> 32);

    /* An outside fill is malformed only for what the message shows, its instrument's valid flag comes later */
    if (!well_shaped(&m) || type < 0x20 || type > 0x26 || (type == 0x25 && (request < 1 || request > 3)) ||
        ((fill || outside) && (price == 0 || qty == 0)) ||
        (outside && (account >= model.cfg.accounts || instrument >= model.cfg.instruments))) {
        count(3, 1, cycle);
        return;
    }
    input_t *in = arrival_insert(&model.report_arrivals, cycle, lane);
    in->msg = m;
}

void mrg_model_md(int lane, long long cycle, const svBitVecVal *beats, int nbeats, int keep_ok)
{
    ensure_ready();
    msg_t m;
    load_msg(&m, beats, nbeats, keep_ok);
    int type = (int)(m.beat[0] & 0xFF);
    int instrument = (int)(m.beat[0] >> 48);
    uint32_t price = (uint32_t)m.beat[1];
    uint32_t ask = (uint32_t)(m.beat[1] >> 32);
    int state = (int)((m.beat[0] >> 8) & 15);
    int extension = (int)((m.beat[0] >> 12) & 15);
    uint32_t reference = (uint32_t)(m.beat[0] >> 16);

    /* The extension count is range-checked in every state, not only in AUCTION */
    int status_bad = state < PLAN_NONE || state > PLAN_HALTED || extension > 7 ||
                     (state == PLAN_AUCTION && reference == 0) ||
                     (state == PLAN_CONTINUOUS && (ask == 0 || price > ask));

    if (!well_shaped(&m) || type < 0x30 || type > 0x32 || instrument >= model.cfg.instruments ||
        (type == 0x30 && price == 0) || (type == 0x31 && (price == 0 || ask == 0 || price > ask)) ||
        (type == 0x32 && status_bad)) {
        count(7, 1, cycle);
        if (type == 0x32)
            count(15, 1, cycle);
        return;
    }
    input_t *in = arrival_insert(&model.md_arrivals, cycle, lane);
    in->msg = m;
}

void mrg_model_write(long long cycle_w, int addr, int data)
{
    ensure_ready();
    uint32_t value = (uint32_t)data;
    long long effective = cycle_w + 3;
    commit_t *c;

    switch (addr & 0xFFFF) {
    case 0x0020:
        c = history_push(&model.kill_history, effective, 0);
        c->rec.kill = value & 1;
        break;
    case 0x0028:
        c = history_push(&model.timeout_history, effective, 0);
        c->rec.timeout = value & 0xFFFF;
        break;

    /* Instrument staging */
    case 0x0100:
        model.stage_instrument_index = value & 0xFFFF;
        break;
    case 0x0104:
        model.stage_instrument.valid = value & 1;
        model.stage_instrument.restricted = (value >> 1) & 1;
        model.stage_instrument.plan_required = (value >> 2) & 1;
        model.stage_instrument.cls = (value >> 4) & 15;
        break;
    case 0x0108:
        model.stage_instrument.tick = value & 0xFFFF;
        break;
    case 0x010C:
        model.stage_instrument.max_qty = value;
        break;
    case 0x0110:
        model.stage_instrument.max_notional = (model.stage_instrument.max_notional & ~0xFFFFFFFFULL) | value;
        break;
    case 0x0114:
        model.stage_instrument.max_notional =
            (model.stage_instrument.max_notional & 0xFFFFFFFFULL) | ((uint64_t)(value & 0x7FFFFFFF) << 32);
        break;
    case 0x011C:
        model.stage_instrument.security = value & 0xFFFF;
        break;
    case 0x0118:
        if (model.stage_instrument_index < model.cfg.instruments) {
            c = history_push(&model.instrument_history, effective, model.stage_instrument_index);
            c->rec.instrument = model.stage_instrument;
            c->rec.instrument.security &= model.cfg.securities - 1;
            *(long long *)fifo_push(&model.sweep_starts) = effective;
        }
        break;

    /* Account staging */
    case 0x0200:
        model.stage_account_index = value & 0xFFFF;
        break;
    case 0x0208:
    case 0x020C:
    case 0x0210:
    case 0x0214:
    case 0x0218:
    case 0x021C:
    case 0x0220:
    case 0x0224: {
        int field = ((addr & 0xFFFF) - 0x0208) / 8;
        int high = ((addr & 0xFFFF) - 0x0208) % 8 != 0;
        uint64_t *limits[4] = {&model.stage_account.max_open_buy, &model.stage_account.max_open_sell,
                               &model.stage_account.max_long, &model.stage_account.max_short};
        uint64_t *limit = limits[field];
        if (high)
            *limit = (*limit & 0xFFFFFFFFULL) | ((uint64_t)(value & 0x7FFFFFFF) << 32);
        else
            *limit = (*limit & ~0xFFFFFFFFULL) | value;
        break;
    }
    case 0x0228:
        model.stage_account.interval = value;
        break;
    case 0x022C:
        model.stage_account.burst = value;
        break;
    case 0x0230:
        if (model.stage_account_index < model.cfg.accounts) {
            c = history_push(&model.account_history, effective, model.stage_account_index);
            c->rec.account = model.stage_account;
            c->rec.account.stp_group &= model.cfg.stp_groups - 1;
            c->rec.account.stp_previous &= model.cfg.stp_groups - 1;
        }
        break;
    case 0x0234:
        model.stage_account.stp_group = value & 0x3F;
        model.stage_account.stp_previous = (value >> 8) & 0x3F;
        break;

    /* Class staging */
    case 0x0300:
        model.stage_class_index = value & 15;
        break;
    case 0x0304:
        model.stage_class.k = value & 15;
        break;
    case 0x0308:
        model.stage_class.factor = value & 0xFFF;
        break;
    case 0x030C:
        model.stage_class.min_width = value & 0xFFFFFF;
        break;
    case 0x0310:
        model.stage_class.max_width = value & 0xFFFFFF;
        break;
    case 0x0314:
        c = history_push(&model.class_history, effective, model.stage_class_index);
        c->rec.cls = model.stage_class;
        *(long long *)fifo_push(&model.sweep_starts) = effective;
        break;
    case 0x0318:
        model.stage_class.auc_fraction = value & 0xFFFF;
        break;
    case 0x031C:
        model.stage_class.auc_step = value & 0xFFFF;
        break;
    case 0x0320:
        model.stage_class.auc_min = value;
        break;

    /* Session staging */
    case 0x0400:
        model.stage_session_index = value & 0xFF;
        break;
    case 0x0404:
        model.stage_session.interval = value;
        break;
    case 0x0408:
        model.stage_session.burst = value;
        break;
    case 0x040C:
        if (model.stage_session_index < model.cfg.sessions) {
            c = history_push(&model.session_history, effective, model.stage_session_index);
            c->rec.session = model.stage_session;
        }
        break;

    /* Security staging and the share read */
    case 0x0500:
        model.stage_security_index = value & 0xFFFF;
        break;
    case 0x0504:
        model.stage_security.enable = value & 1;
        break;
    case 0x0508:
    case 0x050C:
    case 0x0510:
    case 0x0514: {
        int high = (addr & 4) != 0;
        uint64_t *limit = (addr & 0xFFFF) < 0x0510 ? &model.stage_security.max_long : &model.stage_security.max_short;
        if (high)
            *limit = (*limit & 0xFFFFFFFFULL) | ((uint64_t)(value & 0x7FFFFFFF) << 32);
        else
            *limit = (*limit & ~0xFFFFFFFFULL) | value;
        break;
    }
    case 0x0518:
        if (model.stage_security_index < model.cfg.securities) {
            c = history_push(&model.security_history, effective, model.stage_security_index);
            c->rec.security = model.stage_security;
        }
        break;
    case 0x051C: {
        share_read_t *r = (share_read_t *)fifo_push(&model.share_reads);
        r->cycle_w = cycle_w;
        r->index = model.stage_security_index;
        share_read_resolve(0);
        break;
    }

    /* Level read */
    case 0x0600:
        model.stp_index = value & 0xFFFF;
        break;
    case 0x0604: {
        share_read_t *r = (share_read_t *)fifo_push(&model.stp_reads);
        r->cycle_w = cycle_w;
        r->index = model.stp_index;
        stp_read_resolve(0);
        break;
    }

    default:
        break;
    }
}

void mrg_model_advance(long long cycle)
{
    ensure_ready();

    /* Inputs up to cycle fix merges up to cycle + 2 and commits up to cycle + 11 */
    settle_all(cycle);
    merge_arrivals(&model.order_arrivals, &model.orders, &model.last_issue, cycle);
    merge_arrivals(&model.report_arrivals, &model.reports, &model.last_report_merge, cycle);
    merge_arrivals(&model.md_arrivals, &model.md, &model.last_md_merge, cycle);
    run_md(cycle + 2);
    run_commits(cycle + 11);
    if (cycle + 11 > model.committed_until)
        model.committed_until = cycle + 11;
    share_read_resolve(0);
    stp_read_resolve(0);
    count_prune(cycle);
    share_prune(cycle);
    stp_prune(cycle);
}

int mrg_model_expect(int lane, int stream, svBitVecVal *beats, long long *arrival_cycle)
{
    ensure_ready();
    if (lane < 0 || lane > 3 || stream < 0 || stream > 1)
        return 0;
    fifo_t *f = &model.outputs[lane][stream];
    output_t *o = (output_t *)fifo_peek(f);
    if (!o)
        return 0;
    for (int i = 0; i < 4; i++) {
        beats[2 * i] = (svBitVecVal)(o->beat[i] & 0xFFFFFFFFu);
        beats[2 * i + 1] = (svBitVecVal)(o->beat[i] >> 32);
    }
    *arrival_cycle = o->arrival;
    fifo_pop(f);
    return 1;
}

int mrg_model_pending(void)
{
    size_t total = 0;
    for (int lane = 0; lane < 4; lane++)
        for (int stream = 0; stream < 2; stream++)
            total += fifo_count(&model.outputs[lane][stream]);
    return (int)total;
}

long long mrg_model_counter(int index)
{
    if (index < 0 || index >= 128)
        return 0;
    return (long long)model.counters[index];
}

long long mrg_model_counter_at(int index, long long cycle)
{
    if (index < 0 || index >= 128)
        return 0;
    uint64_t value = model.counters[index];
    for (size_t i = 0; i < fifo_count(&model.counts); i++) {
        const count_t *c = (const count_t *)fifo_at(&model.counts, i);
        if (c->index == index && c->cycle >= cycle)
            value -= c->amount;
    }
    return (long long)value;
}

void mrg_model_counter_set(int index, long long value)
{
    ensure_ready();
    if (index < 0 || index >= 128)
        return;
    model.counters[index] = (uint64_t)value;

    /* Earlier increments are part of the new value */
    for (size_t i = 0; i < fifo_count(&model.counts); i++) {
        count_t *c = (count_t *)fifo_at(&model.counts, i);
        if (c->index == index)
            c->amount = 0;
    }
}

int mrg_model_band_write(int *instrument, int *valid, int *low, int *high, long long *cycle)
{
    band_t *b = (band_t *)fifo_peek(&model.band_writes);
    if (!b)
        return 0;
    *instrument = b->instrument;
    *valid = b->valid;
    *low = (int)b->low;
    *high = (int)b->high;
    *cycle = b->effective;
    fifo_pop(&model.band_writes);
    return 1;
}

int mrg_model_plan_write(int *instrument, int *state, int *low, int *high, long long *cycle)
{
    plan_t *p = (plan_t *)fifo_peek(&model.plan_writes);
    if (!p)
        return 0;
    *instrument = p->instrument;
    *state = p->state;
    *low = (int)p->low;
    *high = (int)p->high;
    *cycle = p->effective;
    fifo_pop(&model.plan_writes);
    return 1;
}

int mrg_model_plan_state(int instrument)
{
    if (!model.ready || instrument < 0 || instrument >= model.cfg.instruments)
        return PLAN_UNKNOWN;
    return model.status[instrument].state;
}

int mrg_model_vol_gap(int instrument)
{
    if (!model.ready || instrument < 0 || instrument >= model.cfg.instruments)
        return 0;
    return model.vol[instrument].gap;
}

long long mrg_model_open_buy(int account)
{
    if (!model.ready || account < 0 || account >= model.cfg.accounts)
        return 0;
    return (long long)model.exposure_now[account].open_buy;
}

long long mrg_model_open_sell(int account)
{
    if (!model.ready || account < 0 || account >= model.cfg.accounts)
        return 0;
    return (long long)model.exposure_now[account].open_sell;
}

long long mrg_model_position(int account)
{
    if (!model.ready || account < 0 || account >= model.cfg.accounts)
        return 0;
    return (long long)model.exposure_now[account].position;
}

int mrg_model_is_open(long long id)
{
    if (!model.ready)
        return 0;
    return lookup((uint64_t)id) != NULL;
}

long long mrg_model_sec_open_buy(int security)
{
    if (!model.ready || security < 0 || security >= model.cfg.securities)
        return 0;
    return (long long)model.shares_now[security].open_buy;
}

long long mrg_model_sec_open_sell(int security)
{
    if (!model.ready || security < 0 || security >= model.cfg.securities)
        return 0;
    return (long long)model.shares_now[security].open_sell;
}

long long mrg_model_sec_position(int security)
{
    if (!model.ready || security < 0 || security >= model.cfg.securities)
        return 0;
    return (long long)model.shares_now[security].position;
}

long long mrg_model_sec_snapshot(int field)
{
    if (!model.ready || field < 0 || field > 2)
        return 0;
    share_read_resolve(1);
    return (long long)model.snapshot[field];
}

long long mrg_model_stp_snapshot(int slot, int word)
{
    if (!model.ready || slot < 0 || slot >= STP_SLOTS || word < 0 || word > 1)
        return 0;
    stp_read_resolve(1);
    const stp_level_t *level = &model.stp_snapshot[slot];
    if (word == 0)
        return (long long)level->tag.price;
    return (long long)(((uint32_t)level->live & 0x7FFFF) | ((uint32_t)level->tag.group << 24) |
                       ((uint32_t)level->tag.sell << 31));
}

int mrg_model_stp_live(int instrument, int slot)
{
    if (!model.ready || instrument < 0 || instrument >= model.cfg.instruments || slot < 0 || slot >= STP_SLOTS)
        return 0;
    return stp_row(instrument)[slot].live;
}

int mrg_model_stp_tag(int instrument, int slot, int field)
{
    if (!model.ready || instrument < 0 || instrument >= model.cfg.instruments || slot < 0 || slot >= STP_SLOTS)
        return 0;
    const stp_level_t *level = &stp_row(instrument)[slot];
    if (!level->live)
        return 0;
    if (field == 0)
        return level->tag.group;
    if (field == 1)
        return level->tag.sell;
    if (field == 2)
        return (int)level->tag.price;
    return 0;
}
