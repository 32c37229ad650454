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
} psf;

/* ----------------------------------------------------------------------------
 * Configuration
 * ---------------------------------------------------------------------------- */

void zt_model_psf_reset(void)
{
    memset(&psf, 0, sizeof(psf));
    psf.gate_states = 0xFFFFFFFFu;
}

void zt_psf_model_filter(int index, int data0, int data1)
{
    psf_filter_t *f = &psf.filter[index & 0xFF];
    int blocked = f->blocked;
    f->enable = data0 & 1;
    f->prio_any = (data0 >> 1) & 1;
    f->prio = (data0 >> 2) & 7;
    f->gate = (data0 >> 5) & 0x1F;
    f->meter_en = (data0 >> 10) & 1;
    f->meter = (data0 >> 11) & 0xFF;
    f->block_oversize = (data0 >> 19) & 1;
    f->max_sdu = data1 & 0x7FF;
    f->blocked = blocked;
}

void zt_psf_model_meter(int index, int data0, int data1, int data2, int data3, long long time_fs)
{
    psf_meter_t *m = &psf.meter[index & 0xFF];
    m->cir = data0 & 0xFFFF;
    m->eir = ((uint32_t)data0 >> 16) & 0xFFFF;
    m->cbs = data1 & 0xFFFFF;
    m->ebs = data2 & 0xFFFFF;
    m->cf = data3 & 1;
    m->drop_yellow = (data3 >> 1) & 1;
    m->mark_red_en = (data3 >> 2) & 1;
    m->written_cycle = time_fs / CYCLE_FS + 1;

    /* a write resets both buckets, so earlier charges are gone */
    int kept = 0;
    for (int i = 0; i < psf.charges; i++)
        if (psf.charge[i].meter != (index & 0xFF))
            psf.charge[kept++] = psf.charge[i];
    psf.charges = kept;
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

static void meter_state(int index, int64_t at, int high, int64_t *c, int64_t *e)
{
    const psf_meter_t *m = &psf.meter[index];
    int64_t events[MAX_CHARGES][3];
    int n = 0;

    for (int i = 0; i < psf.charges; i++) {
        const psf_charge_t *ch = &psf.charge[i];
        if (ch->meter != index)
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

static int color_of(int64_t c, int64_t e)
{
    if (c >= TOKEN)
        return GREEN;
    if (e >= TOKEN)
        return YELLOW;
    return RED;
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
    if (sh < 0 || sh >= FILTERS || f->in_port == ZT_MODEL_HOST)
        return;
    if (f->err_kind != ZT_ERR_NONE && f->err_pos < 64)
        return;
    if (!(*must | *may))
        return;

    psf_filter_t *flt = &psf.filter[sh];
    if (!flt->enable || (!flt->prio_any && flt->prio != f->tc))
        return;

    int in = f->in_port;
    int dbyte = decision_byte(f);
    int64_t dec_lo = (f->sfd_fs + (int64_t)dbyte * BYTE_FS) / CYCLE_FS;
    int64_t dec_hi = dec_lo + DECISION_LATE;
    int drop = 0;
    int sure = 1;

    fcount(sh, W_MATCHING, 1);

    /* step 1 and 2 */
    if (flt->blocked == 1) {
        drop = DROP_SDU;
    } else if (flt->max_sdu != 0 && f->len > flt->max_sdu && flt->max_sdu < dbyte + 16) {
        drop = DROP_SDU;
        sure = flt->max_sdu < dbyte;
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

        /* charge, written after the frame end as the core sees it */
        if (!dropped_hi || !dropped_lo) {
            int64_t end = f->end_fs / CYCLE_FS + 8;
            int64_t base = end > dec_lo ? end : dec_lo;
            if (psf.charges < MAX_CHARGES) {
                psf_charge_t *ch = &psf.charge[psf.charges++];
                int color = dropped_lo ? color_hi : color_lo;
                ch->meter = flt->meter;
                ch->bucket = color == GREEN ? 0 : 1;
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
