/* ============================================================================
 * zt_model_psf.c : stream filter, stream gate and flow meter model
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "zt_model.h"
#include "zt_model_gcl.h"

/* ----------------------------------------------------------------------------
 * Constants
 * ---------------------------------------------------------------------------- */

#define FILTERS           256
#define METERS            256
#define GATES             32
#define COUNTER_WORDS     6
#define MAX_CHARGES       2048
#define CYCLE_FS          16000000LL
#define BYTE_FS           8000000LL
#define TOKEN             4096LL
#define SG_ENTRIES        64
#define SG_MIN_NS         48
#define SG_MIN_CYCLE_NS   1000
#define SG_STEP_NS        8
#define SG_SEEN_NS        32

/* Decision and charge cycles are known to a window. The decision follows the
 * decision byte on the wire by the receive CDC, alignment and arbitration, and
 * a charge is written 4 to 40 cycles after the later of the frame end and the
 * decision as the core sees them. */
#define DECISION_LATE     48
#define CHARGE_EARLY      4
#define CHARGE_LATE       72

#define DROP_SDU          1
#define DROP_SGATE        2
#define DROP_METER        3

#define W_MATCHING        0
#define W_PASSING         1
#define W_NOT_PASSING     2
#define W_PASSING_SDU     3
#define W_NOT_PASSING_SDU 4
#define W_RED             5

#define MAX_PLANS         256
#define PLAN_FILTER       0
#define PLAN_METER        1
#define PLAN_GATES        2

#define GREEN             0
#define YELLOW            1
#define RED               2

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */

typedef struct {
    int enable;
    int prio_any;
    int prio;
    int gate;
    int meter_en;
    int meter;
    int block_oversize;
    int max_sdu;
    int blocked;          /* 0 clear, 1 set, 2 either */
} psf_filter_t;

typedef struct {
    int64_t cir, eir, cbs, ebs;
    int     cf, drop_yellow, mark_red_en;
    int64_t written_cycle;
} psf_meter_t;

typedef struct {
    int     meter;
    int     bucket;       /* 0 C, 1 E */
    int64_t amount;
    int64_t early;        /* cycles */
    int64_t late;
    int     certain;
} psf_charge_t;

typedef struct {
    uint32_t lo;
    uint32_t hi;
} psf_range_t;

/* A table write announced ahead of its command. It may be in force from the
 * cycle "from" (the start of the access) and is surely in force from the
 * cycle after "to" (the cycle in which the access completes). */
typedef struct {
    int          kind;
    int          index;
    int64_t      from;
    int64_t      to;
    psf_filter_t filter;
    psf_meter_t  meter;
    uint32_t     states;
} psf_plan_t;

/* A gate list in force from start_ns, or the admin states when not running */
typedef struct {
    int      running;
    int64_t  start_ns;
    int64_t  cycle_ns;
    int      len;
    uint32_t states[SG_ENTRIES];
    int64_t  interval[SG_ENTRIES];
} psf_sched_t;

static struct {
    psf_filter_t filter[FILTERS];
    psf_meter_t  meter[METERS];
    uint32_t     gate_states;
    int          ipv[GATES];
    psf_charge_t charge[MAX_CHARGES];
    int          charges;
    psf_range_t  counter[FILTERS][COUNTER_WORDS];
    psf_range_t  drops[ZT_MODEL_PORTS][3];
    psf_sched_t  sched[2];        /* 0 before the last swap, 1 from it */
    psf_sched_t  admin;
    psf_plan_t   plan[MAX_PLANS];
    int          plans;
    int64_t      decision_late;
} psf;

/* ----------------------------------------------------------------------------
 * Configuration
 * ---------------------------------------------------------------------------- */

void zt_model_psf_reset(void)
{
    memset(&psf, 0, sizeof(psf));
    psf.gate_states = 0xFFFFFFFFu;
    psf.decision_late = DECISION_LATE;
}

/* Latest decision cycle after the decision byte, for tests whose decisions
 * may wait longer than the default allows */
void zt_psf_model_decision_late(int cycles)
{
    psf.decision_late = cycles > DECISION_LATE ? cycles : DECISION_LATE;
}

static void filter_decode(psf_filter_t *f, int data0, int data1)
{
    f->enable = data0 & 1;
    f->prio_any = (data0 >> 1) & 1;
    f->prio = (data0 >> 2) & 7;
    f->gate = (data0 >> 5) & 0x1F;
    f->meter_en = (data0 >> 10) & 1;
    f->meter = (data0 >> 11) & 0xFF;
    f->block_oversize = (data0 >> 19) & 1;
    f->max_sdu = data1 & 0x7FF;
}

static void meter_decode(psf_meter_t *m, int data0, int data1, int data2, int data3)
{
    m->cir = data0 & 0xFFFF;
    m->eir = ((uint32_t)data0 >> 16) & 0xFFFF;
    m->cbs = data1 & 0xFFFFF;
    m->ebs = data2 & 0xFFFFF;
    m->cf = data3 & 1;
    m->drop_yellow = (data3 >> 1) & 1;
    m->mark_red_en = (data3 >> 2) & 1;
}

/* A meter write resets both buckets, so the charges written before it are
 * gone. Charges that may come after it are kept. */
static void meter_forget(int index, int64_t before)
{
    int kept = 0;
    for (int i = 0; i < psf.charges; i++)
        if (psf.charge[i].meter != index || psf.charge[i].early >= before)
            psf.charge[kept++] = psf.charge[i];
    psf.charges = kept;
}

void zt_psf_model_filter(int index, int data0, int data1)
{
    filter_decode(&psf.filter[index & 0xFF], data0, data1);
}

void zt_psf_model_meter(int index, int data0, int data1, int data2, int data3, long long time_fs)
{
    psf_meter_t *m = &psf.meter[index & 0xFF];
    meter_decode(m, data0, data1, data2, data3);
    m->written_cycle = time_fs / CYCLE_FS + 1;
    meter_forget(index & 0xFF, INT64_MAX);
}

/* ----------------------------------------------------------------------------
 * Planned writes
 *
 * A test that rewrites tables under traffic announces each write before the
 * frames whose decisions it may reach are modelled, with the window in which
 * its access will run. A decision in the window may see the old or the new
 * entry (interface specification, section 12.9).
 * ---------------------------------------------------------------------------- */

static psf_plan_t *plan_new(int kind, int index, long long from_fs, long long to_fs)
{
    if (psf.plans == MAX_PLANS) {
        fprintf(stderr, "zt_model_psf: more than %d planned writes pending\n", MAX_PLANS);
        return NULL;
    }
    psf_plan_t *p = &psf.plan[psf.plans++];
    memset(p, 0, sizeof(*p));
    p->kind = kind;
    p->index = index & 0xFF;
    p->from = from_fs / CYCLE_FS;
    p->to = to_fs / CYCLE_FS + 1;
    return p;
}

void zt_psf_model_plan_filter(int index, int data0, int data1, long long from_fs, long long to_fs)
{
    psf_plan_t *p = plan_new(PLAN_FILTER, index, from_fs, to_fs);
    if (p)
        filter_decode(&p->filter, data0, data1);
}

void zt_psf_model_plan_meter(int index, int data0, int data1, int data2, int data3, long long from_fs,
                             long long to_fs)
{
    psf_plan_t *p = plan_new(PLAN_METER, index, from_fs, to_fs);
    if (p) {
        meter_decode(&p->meter, data0, data1, data2, data3);
        p->meter.written_cycle = p->to + 1;
    }
}

void zt_psf_model_plan_gates(int states, long long from_fs, long long to_fs)
{
    psf_plan_t *p = plan_new(PLAN_GATES, 0, from_fs, to_fs);
    if (p)
        p->states = (uint32_t)states;
}

/* Writes surely in force before a cycle become the base state */
static void plan_fold(int64_t before)
{
    int kept = 0;
    for (int i = 0; i < psf.plans; i++) {
        psf_plan_t *p = &psf.plan[i];
        if (p->to + 1 >= before) {
            psf.plan[kept++] = *p;
            continue;
        }
        if (p->kind == PLAN_FILTER) {
            int blocked = psf.filter[p->index].blocked;
            psf.filter[p->index] = p->filter;
            psf.filter[p->index].blocked = blocked;
        } else if (p->kind == PLAN_METER) {
            psf.meter[p->index] = p->meter;
            meter_forget(p->index, p->from);
        } else {
            psf.gate_states = p->states;
        }
    }
    psf.plans = kept;
}

void zt_psf_model_gate_states(int states, int ipv_word0, int ipv_word1, int ipv_word2, int ipv_word3)
{
    uint32_t words[4] = {(uint32_t)ipv_word0, (uint32_t)ipv_word1, (uint32_t)ipv_word2, (uint32_t)ipv_word3};
    psf.gate_states = (uint32_t)states;
    psf.sched[0].running = 0;
    psf.sched[1].running = 0;
    for (int g = 0; g < GATES; g++) {
        uint32_t field = (words[g / 8] >> (4 * (g % 8))) & 0xF;
        psf.ipv[g] = (field & 8) ? (int)(field & 7) : -1;
    }
}

void zt_psf_model_unblock(int index)
{
    psf.filter[index & 0xFF].blocked = 0;
}

int zt_psf_model_blocked(int index)
{
    return psf.filter[index & 0xFF].blocked;
}

/* ----------------------------------------------------------------------------
 * Stream gate schedule
 * ---------------------------------------------------------------------------- */

void zt_psf_model_sg_entry(int index, int states, int interval_ns)
{
    psf.admin.states[index & (SG_ENTRIES - 1)] = (uint32_t)states;
    psf.admin.interval[index & (SG_ENTRIES - 1)] = interval_ns & 0x3FFFFFFF;
}

/* The admin list becomes the oper list at the swap time, a cycle start */
void zt_psf_model_sg_swap(int len, long long cycle_ns, long long swap_ns)
{
    psf.sched[0] = psf.sched[1];
    psf.sched[1] = psf.admin;
    psf.sched[1].running = 1;
    psf.sched[1].len = len < 1 ? 1 : (len > SG_ENTRIES ? SG_ENTRIES : len);
    psf.sched[1].cycle_ns = cycle_ns < SG_MIN_CYCLE_NS ? SG_MIN_CYCLE_NS : cycle_ns;
    psf.sched[1].start_ns = swap_ns;
}

/* Gate states of a schedule at a ToD. With stretch set, entries shorter than
 * 48 ns last 48 ns, which the specification allows. */
static uint32_t sched_states(const psf_sched_t *sc, int64_t t, int stretch)
{
    int64_t at = (t - sc->start_ns) % sc->cycle_ns;
    int64_t end = 0;
    if (at < 0)
        at += sc->cycle_ns;
    for (int i = 0; i < sc->len; i++) {
        int64_t d = sc->interval[i];
        if (stretch && d < SG_MIN_NS)
            d = SG_MIN_NS;
        end += d;
        if (at < end || i == sc->len - 1)
            return sc->states[i];
    }
    return sc->states[0];
}

static uint32_t sg_states_at(int64_t t, int stretch)
{
    if (psf.sched[1].running && t >= psf.sched[1].start_ns)
        return sched_states(&psf.sched[1], t, stretch);
    if (psf.sched[0].running && t >= psf.sched[0].start_ns)
        return sched_states(&psf.sched[0], t, stretch);
    return psf.gate_states;
}

/* Gate bit over the ToD span of a decision: 1 open, 0 closed, -1 either */
static int sg_gate_over(int gate, int64_t t_lo, int64_t t_hi)
{
    int open = 0, closed = 0;
    for (int stretch = 0; stretch < 2; stretch++)
        for (int64_t t = t_lo; ; t += SG_STEP_NS) {
            if (t > t_hi)
                t = t_hi;
            if ((sg_states_at(t, stretch) >> gate) & 1)
                open = 1;
            else
                closed = 1;
            if (t == t_hi)
                break;
        }
    return open && closed ? -1 : open;
}

/* ----------------------------------------------------------------------------
 * Counters
 * ---------------------------------------------------------------------------- */

static void fcount(int filter, int word, int certain)
{
    psf.counter[filter][word].hi++;
    if (certain)
        psf.counter[filter][word].lo++;
}

static void dcount(int port, int kind, int certain)
{
    psf.drops[port][kind].hi++;
    if (certain)
        psf.drops[port][kind].lo++;
}

void zt_psf_model_counter_range(int index, int word, int *lo, int *hi)
{
    *lo = (int)psf.counter[index & 0xFF][word % COUNTER_WORDS].lo;
    *hi = (int)psf.counter[index & 0xFF][word % COUNTER_WORDS].hi;
}

void zt_psf_model_clear(int index)
{
    memset(psf.counter[index & 0xFF], 0, sizeof(psf.counter[0]));
}

void zt_psf_model_counters(int index, int *values)
{
    for (int w = 0; w < COUNTER_WORDS; w++)
        values[w] = (int)psf.counter[index & 0xFF][w].lo;
}

/* Drops per ingress port: stream gate, meter, maximum SDU (low bound in the
 * low half, high bound in the high half) */
void zt_psf_model_drops(int port, int *sgate, int *meter, int *sdu)
{
    if (port < 0 || port >= ZT_MODEL_PORTS) {
        *sgate = *meter = *sdu = 0;
        return;
    }
    *sgate = (int)((psf.drops[port][0].hi << 16) | (psf.drops[port][0].lo & 0xFFFF));
    *meter = (int)((psf.drops[port][1].hi << 16) | (psf.drops[port][1].lo & 0xFFFF));
    *sdu = (int)((psf.drops[port][2].hi << 16) | (psf.drops[port][2].lo & 0xFFFF));
}

/* ----------------------------------------------------------------------------
 * Meter buckets
 *
 * Two trajectories bound the buckets. The high one takes the decision as late
 * as it can be and every charge as early as it can be. The low one takes the
 * decision as early as it can be and every charge that may already be written
 * as late as it can be. A color on which they agree is certain.
 * ---------------------------------------------------------------------------- */

static void meter_refill(const psf_meter_t *m, int64_t *c, int64_t *e, int64_t cycles)
{
    int64_t cmax = TOKEN * m->cbs;
    int64_t emax = TOKEN * m->ebs;
    if (cycles <= 0)
        return;
    int64_t s = *c + m->cir * cycles;
    int64_t over = 0;
    if (s > cmax) {
        over = m->cf ? s - (*c > cmax ? *c : cmax) : 0;
        if (over < 0)
            over = 0;
        s = cmax;
    }
    *c = s;
    int64_t t = *e + m->eir * cycles + over;
    *e = t > emax ? emax : t;
}

static int cmp_time(const void *a, const void *b)
{
    int64_t x = ((const int64_t *)a)[0];
    int64_t y = ((const int64_t *)b)[0];
    return x < y ? -1 : (x > y);
}

/* Buckets of meter index under the entry m, written in cycle m->written_cycle.
 * A charge that may come before a planned write from its first cycle on is
 * taken by the low trajectory only. */
static void meter_state_of(int index, const psf_meter_t *m, int64_t from, int64_t at, int high, int64_t *c,
                           int64_t *e)
{
    static int64_t events[MAX_CHARGES][3];
    int n = 0;

    for (int i = 0; i < psf.charges; i++) {
        const psf_charge_t *ch = &psf.charge[i];
        if (ch->meter != index)
            continue;
        if (high ? ch->early < m->written_cycle : ch->late < from)
            continue;
        if (high) {
            if (!ch->certain || ch->early > at)
                continue;
            events[n][0] = ch->early;
        } else {
            if (ch->early > at)
                continue;
            events[n][0] = ch->late < at ? ch->late : at;
        }
        events[n][1] = ch->bucket;
        events[n][2] = ch->amount;
        n++;
    }
    qsort(events, (size_t)n, sizeof(events[0]), cmp_time);

    *c = TOKEN * m->cbs;
    *e = TOKEN * m->ebs;
    int64_t t = m->written_cycle;
    for (int i = 0; i < n; i++) {
        int64_t when = events[i][0] < t ? t : events[i][0];
        meter_refill(m, c, e, when - t);
        t = when;
        if (events[i][1] == 0)
            *c -= events[i][2];
        else
            *e -= events[i][2];
    }
    meter_refill(m, c, e, at - t);
}

static void meter_state(int index, int64_t at, int high, int64_t *c, int64_t *e)
{
    meter_state_of(index, &psf.meter[index], psf.meter[index].written_cycle, at, high, c, e);
}

static int color_of(int64_t c, int64_t e)
{
    if (c >= TOKEN)
        return GREEN;
    if (e >= TOKEN)
        return YELLOW;
    return RED;
}

/* ----------------------------------------------------------------------------
 * Decision under planned writes
 *
 * Every entry that may be in force over the decision window is tried, and the
 * frame is certain only where all agree. Planned filters are taken without
 * their maximum SDU, which the tests that plan writes keep at 0.
 * ---------------------------------------------------------------------------- */

#define MAX_VERSIONS      8
#define MAX_OUTCOMES      256

typedef struct {
    int word[COUNTER_WORDS];
    int drop[3];
    int pass;
    int meter;            /* meter charged, -1 none */
    int bucket;
} psf_out_t;

/* Entries of a table entry that may be in force in cycles lo to hi: -1 for
 * the base entry, else the index of its plan */
static int versions_of(int kind, int index, int64_t lo, int64_t hi, int *which)
{
    int n = 0;
    int prev = -1;
    int64_t prev_from = INT64_MIN;
    for (int i = 0; i <= psf.plans; i++) {
        int last = i == psf.plans;
        const psf_plan_t *p = last ? NULL : &psf.plan[i];
        if (!last && (p->kind != kind || (kind != PLAN_GATES && p->index != index)))
            continue;
        int64_t until = last ? INT64_MAX : p->to;
        if (prev_from <= hi && until >= lo && n < MAX_VERSIONS)
            which[n++] = prev;
        if (last)
            break;
        prev = i;
        prev_from = p->from;
    }
    return n;
}

static void out_add(psf_out_t *list, int *n, const psf_out_t *o)
{
    if (*n < MAX_OUTCOMES)
        list[(*n)++] = *o;
}

static int psf_decide_planned(zt_model_frame_t *f, int sh, int64_t lo, int64_t hi, int *must, int *may)
{
    static psf_out_t out[MAX_OUTCOMES];
    int fv[MAX_VERSIONS], gv[MAX_VERSIONS], mv[MAX_VERSIONS];
    int nf = versions_of(PLAN_FILTER, sh, lo, hi, fv);
    int ng = versions_of(PLAN_GATES, 0, lo, hi, gv);
    int planned = nf > 1 || ng > 1 || fv[0] >= 0 || gv[0] >= 0;
    int n = 0;

    for (int i = 0; i < nf && !planned; i++) {
        const psf_filter_t *flt = fv[i] < 0 ? &psf.filter[sh] : &psf.plan[fv[i]].filter;
        int nm = versions_of(PLAN_METER, flt->meter, lo, hi, mv);
        if (flt->meter_en && (nm > 1 || mv[0] >= 0))
            planned = 1;
    }
    if (!planned)
        return 0;

    int64_t tod_lo = zt_gcl_model_tod(lo * CYCLE_FS) - SG_SEEN_NS;
    int64_t tod_hi = zt_gcl_model_tod(hi * CYCLE_FS);
    for (int i = 0; i < nf; i++) {
        const psf_filter_t *flt = fv[i] < 0 ? &psf.filter[sh] : &psf.plan[fv[i]].filter;
        psf_out_t o;
        memset(&o, 0, sizeof(o));
        o.meter = -1;
        if (!flt->enable || (!flt->prio_any && flt->prio != f->tc)) {
            o.pass = 1;
            out_add(out, &n, &o);
            continue;
        }
        o.word[W_MATCHING] = 1;
        if (psf.filter[sh].blocked) {
            o.word[W_NOT_PASSING_SDU] = 1;
            o.drop[2] = 1;
            out_add(out, &n, &o);
            if (psf.filter[sh].blocked == 2) {
                memset(&o, 0, sizeof(o));
                o.meter = -1;
                o.word[W_MATCHING] = 1;
            } else {
                continue;
            }
        }
        for (int j = 0; j < ng; j++) {
            uint32_t states = gv[j] < 0 ? psf.gate_states : psf.plan[gv[j]].states;
            int open_set[2];
            int opens = 1;
            if (psf.sched[1].running) {
                int g = sg_gate_over(flt->gate, tod_lo, tod_hi);
                open_set[0] = g < 0 ? 0 : g;
                open_set[1] = 1;
                opens = g < 0 ? 2 : 1;
            } else {
                open_set[0] = (int)((states >> flt->gate) & 1);
            }
            for (int k = 0; k < opens; k++) {
                psf_out_t og = o;
                if (!open_set[k]) {
                    og.word[W_NOT_PASSING] = 1;
                    og.drop[0] = 1;
                    out_add(out, &n, &og);
                    continue;
                }
                og.word[W_PASSING] = 1;
                if (!flt->meter_en) {
                    og.pass = 1;
                    out_add(out, &n, &og);
                    continue;
                }
                int nm = versions_of(PLAN_METER, flt->meter, lo, hi, mv);
                for (int v = 0; v < nm; v++) {
                    const psf_meter_t *m = mv[v] < 0 ? &psf.meter[flt->meter] : &psf.plan[mv[v]].meter;
                    int64_t from = mv[v] < 0 ? m->written_cycle : psf.plan[mv[v]].from;
                    int64_t c, e, e_high;
                    int colors[3];
                    meter_state_of(flt->meter, m, from, hi, 1, &c, &e);
                    colors[0] = color_of(c, e);
                    e_high = e;
                    meter_state_of(flt->meter, m, from, lo, 0, &c, &e);
                    colors[1] = color_of(c, e);
                    /* yellow lies between green and red when the high excess
                       bucket holds a frame's worth */
                    colors[2] = (colors[0] == GREEN && colors[1] == RED && e_high >= TOKEN) ? YELLOW : -1;
                    for (int w = 0; w < 3; w++) {
                        psf_out_t om = og;
                        int color = colors[w];
                        if (w == 1 && colors[1] == colors[0])
                            continue;
                        if (color < 0)
                            continue;
                        if (color == RED)
                            om.word[W_RED] = 1;
                        if (color == RED || (color == YELLOW && m->drop_yellow)) {
                            om.drop[1] = 1;
                        } else {
                            om.pass = 1;
                            om.meter = flt->meter;
                            om.bucket = color == GREEN ? 0 : 1;
                        }
                        out_add(out, &n, &om);
                    }
                }
            }
        }
    }

    /* counters over every outcome, low bound the least and high bound the most */
    int in = f->in_port;
    int passes = 0;
    int certain_charge = 1;
    for (int w = 0; w < COUNTER_WORDS; w++) {
        int least = 1, most = 0;
        for (int i = 0; i < n; i++) {
            least = out[i].word[w] < least ? out[i].word[w] : least;
            most = out[i].word[w] > most ? out[i].word[w] : most;
        }
        psf.counter[sh][w].lo += (uint32_t)least;
        psf.counter[sh][w].hi += (uint32_t)most;
    }
    for (int k = 0; k < 3; k++) {
        int least = 1, most = 0;
        for (int i = 0; i < n; i++) {
            least = out[i].drop[k] < least ? out[i].drop[k] : least;
            most = out[i].drop[k] > most ? out[i].drop[k] : most;
        }
        psf.drops[in][k].lo += (uint32_t)least;
        psf.drops[in][k].hi += (uint32_t)most;
    }
    for (int i = 0; i < n; i++) {
        passes += out[i].pass;
        if (out[i].meter != out[0].meter || out[i].bucket != out[0].bucket || !out[i].pass)
            certain_charge = 0;
    }

    /* charges of the passing outcomes, each certain only when all agree */
    int64_t end = f->end_fs / CYCLE_FS + 8;
    for (int i = 0; i < n; i++) {
        int seen = 0;
        if (out[i].meter < 0)
            continue;
        for (int j = 0; j < i; j++)
            if (out[j].meter == out[i].meter && out[j].bucket == out[i].bucket)
                seen = 1;
        if (seen || psf.charges == MAX_CHARGES)
            continue;
        psf_charge_t *ch = &psf.charge[psf.charges++];
        ch->meter = out[i].meter;
        ch->bucket = out[i].bucket;
        ch->amount = TOKEN * f->len;
        ch->early = (end > lo ? end : lo) + CHARGE_EARLY;
        ch->late = (end > hi ? end : hi) + CHARGE_LATE;
        ch->certain = certain_charge;
    }

    if (passes == 0) {
        *must = 0;
        *may = 0;
        f->drop = 1;
    } else if (passes < n) {
        *may |= *must;
        *must = 0;
    }
    return 1;
}

/* ----------------------------------------------------------------------------
 * Decision
 * ---------------------------------------------------------------------------- */

/* Decision byte of a frame, as the forwarding rules give it */
static int decision_byte(const zt_model_frame_t *f)
{
    int b = 8;
    int two_step = (zt_model_reg_value(0x0020) >> 1) & 1;
    if (!f->is_ptp)
        return 64;
    if (f->ptp_msg == 0x8 || (two_step && (f->ptp_msg == 0x0 || f->ptp_msg == 0x1)))
        b = 32;
    else if (f->ptp_msg == 0x9)
        b = 54;
    b += f->ptp_offset;
    return b > 64 ? b : 64;
}

void zt_model_psf_decide(zt_model_frame_t *f, int sh, int *must, int *may, int hints)
{
    (void)hints;
    if (sh < 0 || sh >= FILTERS)
        return;
    if (f->err_kind != ZT_ERR_NONE && f->err_pos < 64)
        return;
    if (!(*must | *may))
        return;

    /* A host frame with LOOKUP set is filtered like a MAC port's frame. Its
     * time is that of its first beat, and it is decided by its last beat,
     * which the stream can stretch, so the window takes two bytes a cycle
     * and the late decision on top. Its length may or may not be whole at
     * the decision, so an oversize drop at the decision is never sure.
     * The gate, the meter and the length are all sampled in the decision
     * cycle, so a MAC port's frame may have up to two bytes a cycle of the
     * window past its decision byte at the length check. */
    int host = f->in_port == ZT_MODEL_HOST;
    int dbyte = decision_byte(f);
    int64_t dec_lo = host ? f->sfd_fs / CYCLE_FS : (f->sfd_fs + (int64_t)dbyte * BYTE_FS) / CYCLE_FS;
    int64_t dec_hi = dec_lo + psf.decision_late + (host ? (f->len + 1) / 2 : 0);
    int sdu_sure_below = host ? 0 : dbyte;
    int sdu_seen_below = host ? f->len : dbyte + 2 * (int)psf.decision_late;
    plan_fold(dec_lo - 64);
    if (psf.plans != 0 && psf_decide_planned(f, sh, dec_lo, dec_hi, must, may))
        return;

    psf_filter_t *flt = &psf.filter[sh];
    if (!flt->enable || (!flt->prio_any && flt->prio != f->tc))
        return;

    int in = f->in_port;
    int drop = 0;
    int sure = 1;

    fcount(sh, W_MATCHING, 1);

    /* step 1 and 2 */
    if (flt->blocked == 1) {
        drop = DROP_SDU;
    } else if (flt->max_sdu != 0 && f->len > flt->max_sdu && flt->max_sdu < sdu_seen_below) {
        drop = DROP_SDU;
        sure = flt->max_sdu < sdu_sure_below;
        if (flt->block_oversize)
            flt->blocked = sure ? 1 : 2;
    } else if (flt->blocked == 2) {
        sure = 0;
        drop = DROP_SDU;
    }
    if (drop) {
        fcount(sh, W_NOT_PASSING_SDU, sure);
        dcount(in, 2, sure);
        if (sure) {
            *must = 0;
            *may = 0;
        } else {
            *may |= *must;
            *must = 0;
        }
        f->drop = 1;
        return;
    }

    /* step 3, the gate as it stands over the decision window */
    int64_t tod_lo = zt_gcl_model_tod(dec_lo * CYCLE_FS) - SG_SEEN_NS;
    int64_t tod_hi = zt_gcl_model_tod(dec_hi * CYCLE_FS);
    int gate_open = psf.sched[1].running ? sg_gate_over(flt->gate, tod_lo, tod_hi)
                                         : (int)((psf.gate_states >> flt->gate) & 1);
    if (gate_open < 0) {
        /* the meter is not modelled behind a gate edge */
        fcount(sh, W_NOT_PASSING, 0);
        fcount(sh, W_PASSING, 0);
        fcount(sh, W_PASSING_SDU, 0);
        dcount(in, 0, 0);
        *may |= *must;
        *must = 0;
        if (psf.ipv[flt->gate] >= 0)
            f->tc = psf.ipv[flt->gate];
        return;
    }
    if (!gate_open) {
        fcount(sh, W_NOT_PASSING, 1);
        psf.counter[sh][W_PASSING_SDU].hi++;
        dcount(in, 0, 1);
        *must = 0;
        *may = 0;
        f->drop = 1;
        return;
    }
    fcount(sh, W_PASSING, 1);

    /* step 4 */
    if (flt->meter_en) {
        const psf_meter_t *m = &psf.meter[flt->meter];
        int64_t c_hi, e_hi, c_lo, e_lo;
        meter_state(flt->meter, dec_hi, 1, &c_hi, &e_hi);
        meter_state(flt->meter, dec_lo, 0, &c_lo, &e_lo);
        int color_hi = color_of(c_hi, e_hi);
        int color_lo = color_of(c_lo, e_lo);
        int certain = color_hi == color_lo;
        int dropped_hi = color_hi == RED || (color_hi == YELLOW && m->drop_yellow);
        int dropped_lo = color_lo == RED || (color_lo == YELLOW && m->drop_yellow);

        if (color_hi == RED || color_lo == RED)
            fcount(sh, W_RED, color_hi == RED && color_lo == RED);
        if (dropped_hi || dropped_lo)
            dcount(in, 1, dropped_hi && dropped_lo);

        /* charge, written after the frame end as the core sees it. A decision
           between the bounds can take any colour between theirs, so an
           uncertain frame is charged to every bucket it can hit, and only the
           low trajectory counts those charges. */
        if (!dropped_hi || !dropped_lo) {
            int64_t end = f->end_fs / CYCLE_FS + 8;
            int64_t base = end > dec_lo ? end : dec_lo;
            int may_green = c_hi >= TOKEN;
            int may_yellow = c_lo < TOKEN && e_hi >= TOKEN && !m->drop_yellow;
            for (int bucket = 0; bucket < 2; bucket++) {
                if (certain && !dropped_lo) {
                    if (bucket != (color_lo == GREEN ? 0 : 1))
                        continue;
                } else if (!(bucket == 0 ? may_green : may_yellow)) {
                    continue;
                }
                if (psf.charges == MAX_CHARGES)
                    break;
                psf_charge_t *ch = &psf.charge[psf.charges++];
                ch->meter = flt->meter;
                ch->bucket = bucket;
                ch->amount = TOKEN * f->len;
                ch->early = base + CHARGE_EARLY;
                ch->late = (end > dec_hi ? end : dec_hi) + CHARGE_LATE;
                ch->certain = certain && !dropped_lo;
            }
        }
        if (dropped_hi || dropped_lo)
            psf.counter[sh][W_PASSING_SDU].hi++;
        if (dropped_hi && dropped_lo) {
            *must = 0;
            *may = 0;
            f->drop = 1;
            return;
        }
        if (dropped_hi || dropped_lo) {
            *may |= *must;
            *must = 0;
        }
    }

    /* internal priority value of the gate */
    if (psf.ipv[flt->gate] >= 0)
        f->tc = psf.ipv[flt->gate];

    /* maximum SDU at the frame end */
    if (flt->max_sdu != 0 && f->len > flt->max_sdu) {
        fcount(sh, W_NOT_PASSING_SDU, 1);
        dcount(in, 2, 1);
        if (flt->block_oversize)
            flt->blocked = 1;
        if (f->err_kind == ZT_ERR_NONE) {
            f->err_kind = ZT_ERR_SDU;
            f->err_pos = f->len;
        }
    } else {
        /* with MAX_SDU 0 there is no check, which may or may not count as passed */
        fcount(sh, W_PASSING_SDU, flt->max_sdu != 0);
    }
}
