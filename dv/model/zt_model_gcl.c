/* ============================================================================
 * zt_model_gcl.c : gate windows, guard band, shaper and truncation model
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "zt_model.h"
#include "zt_model_gcl.h"

/* ----------------------------------------------------------------------------
 * Constants
 * ---------------------------------------------------------------------------- */

#define PORTS             8
#define CLASSES           8
#define LIST_DEPTH        256
#define MAX_SEGMENTS      64
#define MAX_TOD_MAPS      64
#define CHANGE_BOUND_NS   24576LL
#define BYTE_NS           8LL
#define FS_PER_NS         1000000LL
#define CYCLE_NS          16LL
#define EDGE_TOL_NS       16LL
#define CREDIT_LINE       (8LL * 65536LL)
#define CREDIT_FRAME_EXTRA 20LL
#define GRANT_LEAD_NS     1056LL
#define GUARD_FRAME_MAX   2000
#define MSG_LEN           512

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */

typedef struct {
    uint8_t  gates;
    uint32_t interval;
} gcl_entry_t;

typedef struct {
    gcl_entry_t entry[LIST_DEPTH];
    int         len;
    int64_t     base;
    int64_t     cycle;
    int64_t     ext;
} gcl_list_t;

/* One oper list from its change time until the next one */
typedef struct {
    gcl_list_t list;
    int64_t    start;
    int64_t    end;          /* INT64_MAX while no change follows */
    int64_t    next_ext;     /* extension of the list that follows */
} gcl_segment_t;

typedef struct {
    int64_t sim_fs;
    int64_t tod_ns;
} tod_map_t;

typedef struct {
    int     enabled;
    int64_t idle_slope;      /* 2^-16 of the line rate */
    int     started;
    double  credit;          /* 2^-16 bit, upper bound of the shaper's credit */
    int64_t last_ns;         /* ToD of the last update */
    double  worst;
} cbs_t;

typedef struct {
    int     active;
    int     cls;
    int64_t slope;
    int64_t mark_ns;         /* ToD at which open_ns is taken */
    int64_t open_ns;         /* open time of the gate since the start */
    int64_t charged;         /* 2^-16 bit of the class's frames */
    int64_t lo;              /* start credit at least this */
    int64_t hi;              /* start credit below this */
    int64_t lo_ns;
    int64_t hi_ns;
    int     shaped;
    int     lower;
    int     skipped;
    int     failed;
} replay_t;

static struct {
    gcl_list_t    admin[PORTS];
    gcl_segment_t seg[PORTS][MAX_SEGMENTS];
    int           segs[PORTS];
    tod_map_t     map[MAX_TOD_MAPS];
    int           maps;
    int           max_sdu[PORTS][CLASSES];
    cbs_t         cbs[PORTS][CLASSES];
    int64_t       checked;
    int64_t       overruns;
    int64_t       early;
    int64_t       worst_start_ns;
    int64_t       worst_end_ns;
    char          msg[MSG_LEN];
} gcl;

static replay_t replay[PORTS];

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ---------------------------------------------------------------------------- */

static int64_t floor_div(int64_t a, int64_t b)
{
    int64_t q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0)))
        q--;
    return q;
}

static int64_t mod_pos(int64_t a, int64_t b)
{
    int64_t r = a % b;
    return r < 0 ? r + b : r;
}

/* ----------------------------------------------------------------------------
 * Reset and configuration
 * ---------------------------------------------------------------------------- */

void zt_gcl_model_reset(void)
{
    memset(&gcl, 0, sizeof(gcl));
    memset(replay, 0, sizeof(replay));
    gcl.worst_start_ns = INT64_MAX;
    gcl.worst_end_ns = INT64_MAX;
}

void zt_gcl_model_entry(int port, int index, int gates, int interval)
{
    if (port < 0 || port >= PORTS || index < 0 || index >= LIST_DEPTH)
        return;
    gcl.admin[port].entry[index].gates = (uint8_t)gates;
    gcl.admin[port].entry[index].interval = (uint32_t)interval;
}

void zt_gcl_model_admin(int port, long long base_ns, long long cycle_ns, long long ext_ns, int len)
{
    if (port < 0 || port >= PORTS)
        return;
    gcl.admin[port].base = base_ns;
    gcl.admin[port].cycle = cycle_ns;
    gcl.admin[port].ext = ext_ns;
    gcl.admin[port].len = len;
}

/* Change time of a request taken at ToD t */
long long zt_gcl_model_change_time(int port, long long t_ns)
{
    const gcl_list_t *a = &gcl.admin[port];
    int64_t bound = t_ns + CHANGE_BOUND_NS + a->ext;
    if (a->cycle <= 0)
        return -1;
    if (a->base >= bound)
        return a->base;
    return bound + mod_pos(a->base - bound, a->cycle);
}

/* The admin list becomes oper at s. The old oper list keeps its entries as
 * the new admin list, as after the swap in the design. */
void zt_gcl_model_swap(int port, long long s_ns)
{
    gcl_segment_t *seg;
    gcl_list_t old_oper;
    int had_oper;

    if (port < 0 || port >= PORTS || gcl.segs[port] == MAX_SEGMENTS)
        return;
    had_oper = gcl.segs[port] > 0;
    if (had_oper) {
        gcl_segment_t *last = &gcl.seg[port][gcl.segs[port] - 1];
        last->end = s_ns;
        last->next_ext = gcl.admin[port].ext;
        old_oper = last->list;
    }
    seg = &gcl.seg[port][gcl.segs[port]++];
    seg->list = gcl.admin[port];
    seg->start = s_ns;
    seg->end = INT64_MAX;
    seg->next_ext = 0;
    if (had_oper)
        gcl.admin[port] = old_oper;
}

/* Drop a segment that has not started, for example after the change was refused */
void zt_gcl_model_unswap(int port)
{
    if (port < 0 || port >= PORTS || gcl.segs[port] == 0)
        return;
    gcl.segs[port]--;
    if (gcl.segs[port] > 0)
        gcl.seg[port][gcl.segs[port] - 1].end = INT64_MAX;
}

void zt_gcl_model_max_sdu(int port, int cls, int bytes)
{
    if (port >= 0 && port < PORTS && cls >= 0 && cls < CLASSES)
        gcl.max_sdu[port][cls] = bytes & 0x7FF;
}

static int64_t tod_of(int64_t sim_fs, int which);

/* The credit is zero when the shaper is enabled, and the bound grows from
 * then on, because the class may wait before its first frame is seen. */
void zt_gcl_model_cbs(int port, int cls, int enabled, int idle_slope, long long enable_fs)
{
    if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES)
        return;
    cbs_t *c = &gcl.cbs[port][cls];
    memset(c, 0, sizeof(*c));
    c->enabled = enabled;
    c->idle_slope = idle_slope;
    c->started = enabled;
    c->last_ns = tod_of(enable_fs, -1);
}

/* ----------------------------------------------------------------------------
 * ToD against simulation time
 * ---------------------------------------------------------------------------- */

/* A software time set leaves the running oper list in place for every ToD
 * before its change time too, because the engine recomputes its cycle from
 * the base time, backward if need be. Earlier lists are gone. */
static void realign(int64_t old_tod)
{
    for (int p = 0; p < PORTS; p++) {
        int active = -1;
        for (int i = 0; i < gcl.segs[p]; i++)
            if (gcl.seg[p][i].start <= old_tod)
                active = i;
        if (active < 0)
            continue;
        for (int i = 0; i < active; i++) {
            gcl.seg[p][i].start = INT64_MIN;
            gcl.seg[p][i].end = INT64_MIN;
        }
        gcl.seg[p][active].start = INT64_MIN;
    }
}

void zt_gcl_model_tod_map(long long sim_fs, long long tod_ns)
{
    if (gcl.maps > 0)
        realign(tod_of(sim_fs, gcl.maps - 1));
    if (gcl.maps == MAX_TOD_MAPS) {
        memmove(gcl.map, gcl.map + 1, sizeof(gcl.map[0]) * (MAX_TOD_MAPS - 1));
        gcl.maps--;
    }
    gcl.map[gcl.maps].sim_fs = sim_fs;
    gcl.map[gcl.maps].tod_ns = tod_ns;
    gcl.maps++;
}

static int64_t tod_of(int64_t sim_fs, int which)
{
    int i = which;
    if (i < 0) {
        for (i = gcl.maps - 1; i > 0 && gcl.map[i].sim_fs > sim_fs; i--)
            ;
    }
    if (gcl.maps == 0)
        return sim_fs / FS_PER_NS;
    return gcl.map[i].tod_ns + floor_div(sim_fs - gcl.map[i].sim_fs, FS_PER_NS);
}

long long zt_gcl_model_tod(long long sim_fs)
{
    return tod_of(sim_fs, -1);
}

/* ----------------------------------------------------------------------------
 * Gate states
 * ---------------------------------------------------------------------------- */

/* Gates of a list at offset o into a cycle, and the offset where they may change */
static uint8_t list_state(const gcl_list_t *l, int64_t o, int64_t *piece_end)
{
    int64_t acc = 0;
    for (int i = 0; i < l->len; i++) {
        if (l->entry[i].interval == 0)
            continue;
        acc += l->entry[i].interval;
        if (o < acc) {
            *piece_end = acc < l->cycle ? acc : l->cycle;
            return l->entry[i].gates;
        }
        if (acc >= l->cycle)
            break;
    }
    *piece_end = l->cycle;
    return l->len > 0 ? l->entry[l->len - 1].gates : 0xFF;
}

/* Gates of the last entry that runs before the end of a cycle */
static uint8_t list_final(const gcl_list_t *l)
{
    int64_t end;
    return list_state(l, l->cycle - 1, &end);
}

/* Gate states of a port at ToD t, and the ToD at which they may next change */
static uint8_t gates_at(int port, int64_t t, int64_t *next)
{
    int n = gcl.segs[port];
    const gcl_segment_t *seg = NULL;

    for (int i = n - 1; i >= 0; i--) {
        if (gcl.seg[port][i].end == INT64_MIN)
            continue;
        if (gcl.seg[port][i].start <= t) {
            seg = &gcl.seg[port][i];
            break;
        }
    }
    if (!seg || t >= seg->end) {
        /* no oper list yet, every gate open */
        *next = INT64_MAX;
        for (int i = 0; i < n; i++)
            if (gcl.seg[port][i].end != INT64_MIN && gcl.seg[port][i].start > t) {
                *next = gcl.seg[port][i].start;
                break;
            }
        if (seg && t >= seg->end)
            *next = INT64_MAX;
        return 0xFF;
    }

    const gcl_list_t *l = &seg->list;
    int64_t c = l->base + floor_div(t - l->base, l->cycle) * l->cycle;
    int64_t piece_end;
    uint8_t g;

    /* No cycle starts in the extension before the change, and the states in
     * force before the first such start hold until the change. Otherwise the
     * running cycle is cut at the change. */
    if (seg->end != INT64_MAX && seg->next_ext > 0) {
        int64_t from = seg->end - seg->next_ext;
        int64_t first = l->base - floor_div(l->base - from, l->cycle) * l->cycle;
        if (first < seg->end && first > seg->start && t >= first) {
            *next = seg->end;
            return list_final(l);
        }
    }
    g = list_state(l, t - c, &piece_end);
    *next = c + piece_end;
    if (*next > seg->end)
        *next = seg->end;
    return g;
}

int zt_gcl_model_gates(int port, long long tod_ns, long long *next_ns)
{
    int64_t next;
    int g = gates_at(port, tod_ns, &next);
    *next_ns = next;
    return g;
}

/* Next ToD at or after t at which the gate of a class is open, or closes */
long long zt_gcl_model_next_edge(int port, int cls, long long tod_ns, int want_open)
{
    int64_t t = tod_ns;
    for (int k = 0; k < 100000; k++) {
        int64_t next;
        uint8_t g = gates_at(port, t, &next);
        if ((((g >> cls) & 1) != 0) == (want_open != 0))
            return t;
        if (next == INT64_MAX)
            return -1;
        t = next;
    }
    return -1;
}

/* 1 when the gate of a class is open throughout [from, to) */
static int open_throughout(int port, int cls, int64_t from, int64_t to, int64_t *bad_at)
{
    int64_t t = from;
    while (t < to) {
        int64_t next;
        uint8_t g = gates_at(port, t, &next);
        if (!((g >> cls) & 1)) {
            *bad_at = t;
            return 0;
        }
        if (next <= t)
            break;
        t = next;
    }
    return 1;
}

/* ----------------------------------------------------------------------------
 * Window check of one transmitted frame
 *
 * The transmission runs from the first preamble byte for 8 (L + 8) ns. It
 * must lie inside one open window of its class. Starts are allowed one core
 * cycle early, because the ToD reference is taken from an APB snapshot.
 * ---------------------------------------------------------------------------- */

int zt_gcl_model_check(int port, int cls, long long first_fs, int len, int map_from, int map_to)
{
    gcl.msg[0] = 0;
    if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES)
        return 0;
    gcl.checked++;

    int ok_any = 0;
    char text[MSG_LEN] = "";
    for (int m = map_from; m <= map_to; m++) {
        int64_t start = tod_of(first_fs, m);
        int64_t end = start + BYTE_NS * (len + 8);
        int64_t bad_start = 0, bad_end = 0;
        int start_ok = open_throughout(port, cls, start + EDGE_TOL_NS, start + EDGE_TOL_NS + 1, &bad_start);
        int whole_ok = open_throughout(port, cls, start + EDGE_TOL_NS, end, &bad_end);
        if (start_ok && whole_ok) {
            int64_t close_at = zt_gcl_model_next_edge(port, cls, end, 0);
            if (close_at >= 0 && close_at - end < gcl.worst_end_ns)
                gcl.worst_end_ns = close_at - end;
            ok_any = 1;
            break;
        }
        if (!start_ok)
            snprintf(text, MSG_LEN, "port %d class %d: a %d-byte frame starts at ToD %lld.%09lld with the gate closed",
                     port, cls, len, (long long)(start / 1000000000LL), (long long)(start % 1000000000LL));
        else
            snprintf(text, MSG_LEN,
                     "port %d class %d: a %d-byte frame from ToD %lld.%09lld to %lld.%09lld overruns its window, "
                     "closed at %lld.%09lld",
                     port, cls, len, (long long)(start / 1000000000LL), (long long)(start % 1000000000LL),
                     (long long)(end / 1000000000LL), (long long)(end % 1000000000LL),
                     (long long)(bad_end / 1000000000LL), (long long)(bad_end % 1000000000LL));
    }
    if (ok_any)
        return 0;
    gcl.overruns++;
    snprintf(gcl.msg, MSG_LEN, "%s", text);
    return 1;
}

int zt_gcl_model_map_count(void)
{
    return gcl.maps;
}

/* ----------------------------------------------------------------------------
 * Credit-based shaper, upper bound of the credit
 *
 * The bound assumes the class waits whenever it is not sending, so the credit
 * grows at idleSlope in every open cycle and never resets to zero. A frame of
 * a shaped class may start only when its credit is at or above zero, so a
 * start with the bound below zero is a violation.
 * ---------------------------------------------------------------------------- */

static void cbs_advance(int port, int cls, cbs_t *c, int64_t to_ns)
{
    int64_t t = c->last_ns;
    while (t < to_ns) {
        int64_t next;
        uint8_t g = gates_at(port, t, &next);
        int64_t stop = next < to_ns ? next : to_ns;
        if (stop <= t)
            stop = to_ns;
        if ((g >> cls) & 1)
            c->credit += (double)(stop - t) / (double)CYCLE_NS * 16.0 * (double)c->idle_slope;
        t = stop;
    }
    c->last_ns = to_ns;
}

/* Returns the credit bound at the start in units of bytes, negative for a violation */
double zt_gcl_model_cbs_frame(int port, int cls, long long first_fs, int len)
{
    if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES)
        return 0.0;
    cbs_t *c = &gcl.cbs[port][cls];
    if (!c->enabled)
        return 0.0;
    int64_t start = tod_of(first_fs, -1);
    int64_t end = start + BYTE_NS * (len + 8);
    if (!c->started) {
        c->started = 1;
        c->credit = 0.0;
        c->last_ns = start;
        c->worst = 0.0;
    }
    cbs_advance(port, cls, c, start);
    double at_start = c->credit / (double)CREDIT_LINE;
    if (at_start < c->worst)
        c->worst = at_start;
    c->credit -= (double)(len + CREDIT_FRAME_EXTRA) * (double)CREDIT_LINE;
    cbs_advance(port, cls, c, end);
    return at_start;
}

double zt_gcl_model_cbs_worst(int port, int cls)
{
    return gcl.cbs[port][cls].worst;
}

/* ----------------------------------------------------------------------------
 * Credit replay of a backlogged shaped class
 *
 * While a shaped class has a frame waiting all the time, its credit is its
 * unknown value at the start of the replay plus IDLE_SLOPE per ns of open
 * gate, less (L + 20) bytes for each of its frames. A frame of the class needs
 * a credit at or above zero at its grant, which bounds the start value from
 * below. A lower-class frame granted while the shaped gate is open and the
 * guard band would pass the shaped head needs a negative credit, which bounds
 * it from above. The run breaks the shaper's rules when no start value meets
 * both bounds.
 *
 * The grant precedes the first preamble byte by at most 1,056 ns (section
 * 8.5), so a shaped frame is taken at its first byte and a lower frame 1,056
 * ns before it. Both choices lean toward a pass.
 *
 * Section 8.7 bars a shaped class from a grant while the MAC still takes its
 * own frame, and does not say whether a lower class may take that turn. The
 * replay charges every earlier shaped frame in full before a lower frame, so
 * such a turn counts against the design, because with it the share that
 * section 8.7 promises cannot hold.
 * ---------------------------------------------------------------------------- */

/* Open time of a class's gate over [from, to) */
static int64_t open_time(int port, int cls, int64_t from, int64_t to)
{
    int64_t sum = 0;
    int64_t t = from;
    while (t < to) {
        int64_t next;
        uint8_t g = gates_at(port, t, &next);
        int64_t stop = next < to && next > t ? next : to;
        if ((g >> cls) & 1)
            sum += stop - t;
        t = stop;
    }
    return sum;
}

/* Credit less the start value at ToD t, with every frame charged so far */
static int64_t replay_credit(int port, replay_t *r, int64_t t)
{
    int64_t open = t >= r->mark_ns ? r->open_ns + open_time(port, r->cls, r->mark_ns, t)
                                   : r->open_ns - open_time(port, r->cls, t, r->mark_ns);
    return r->slope * open - r->charged;
}

void zt_gcl_model_replay_start(int port, int cls, long long from_fs)
{
    if (port < 0 || port >= PORTS || cls < 0 || cls >= CLASSES)
        return;
    replay_t *r = &replay[port];
    memset(r, 0, sizeof(*r));
    r->active = 1;
    r->cls = cls;
    r->slope = gcl.cbs[port][cls].idle_slope;
    r->mark_ns = tod_of(from_fs, -1);
    r->lo = INT64_MIN;
    r->hi = INT64_MAX;
}

/* Takes every frame sent on the port in order. Returns 1 for the frame that
 * first leaves no start value, with the message set. */
int zt_gcl_model_replay_frame(int port, int cls, long long first_fs, int len)
{
    if (port < 0 || port >= PORTS || !replay[port].active)
        return 0;
    replay_t *r = &replay[port];
    int64_t first = tod_of(first_fs, -1);
    int     was_ok = r->lo < r->hi;

    if (cls == r->cls) {
        int64_t need = -replay_credit(port, r, first);
        if (need > r->lo) {
            r->lo = need;
            r->lo_ns = first;
        }
        r->open_ns += open_time(port, r->cls, r->mark_ns, first);
        r->mark_ns = first;
        r->charged += (int64_t)(len + CREDIT_FRAME_EXTRA) * CREDIT_LINE;
        r->shaped++;
    } else if (cls < r->cls) {
        int     sdu = gcl.max_sdu[port][r->cls];
        int64_t guard = BYTE_NS * ((sdu ? sdu : GUARD_FRAME_MAX) + 8) + GRANT_LEAD_NS;
        int64_t bad;
        int64_t grant = first - GRANT_LEAD_NS;
        if (!open_throughout(port, r->cls, grant - EDGE_TOL_NS, first + guard + EDGE_TOL_NS, &bad)) {
            r->skipped++;
            return 0;
        }
        int64_t limit = -replay_credit(port, r, grant);
        if (limit < r->hi) {
            r->hi = limit;
            r->hi_ns = first;
        }
        r->lower++;
    }
    if (was_ok && r->lo >= r->hi && !r->failed) {
        r->failed = 1;
        snprintf(gcl.msg, MSG_LEN,
                 "port %d class %d: no credit fits both the class frame sent at ToD %lld.%09lld and the lower-class "
                 "frame sent at %lld.%09lld, the lower class went ahead with %0.1f bytes of credit",
                 port, r->cls, (long long)(r->lo_ns / 1000000000LL), (long long)(r->lo_ns % 1000000000LL),
                 (long long)(r->hi_ns / 1000000000LL), (long long)(r->hi_ns % 1000000000LL),
                 (double)(r->lo - r->hi) / (double)CREDIT_LINE);
        return 1;
    }
    return 0;
}

/* Room between the bounds in bytes, negative when the rules were broken */
double zt_gcl_model_replay_room(int port, int *shaped, int *lower, int *skipped)
{
    replay_t *r = &replay[port];
    *shaped = r->shaped;
    *lower = r->lower;
    *skipped = r->skipped;
    if (r->lo == INT64_MIN || r->hi == INT64_MAX)
        return 1.0e9;
    return (double)(r->hi - r->lo) / (double)CREDIT_LINE;
}

void zt_gcl_model_replay_stop(int port)
{
    if (port >= 0 && port < PORTS)
        replay[port].active = 0;
}

/* ----------------------------------------------------------------------------
 * queueMaxSDU truncation of an egress copy
 * ---------------------------------------------------------------------------- */

int zt_model_gcl_check(const zt_model_frame_t *f, int port, const uint8_t *obs, int len, int tx_er, char *msg,
                       int msg_len)
{
    if (port < 0 || port >= PORTS || f->tc < 0 || f->tc >= CLASSES)
        return ZT_CHECK_UNHANDLED;
    int limit = gcl.max_sdu[port][f->tc];
    if (limit == 0 || f->len <= limit)
        return ZT_CHECK_UNHANDLED;
    if (len < 30 || memcmp(obs, f->data, 30) != 0)
        return ZT_CHECK_OTHER;
    if (len != limit) {
        snprintf(msg, (size_t)msg_len, "frame %d of %d bytes to port %d class %d: %d bytes sent, MAX_SDU %d", f->id,
                 f->len, port, f->tc, len, limit);
        return ZT_CHECK_MISMATCH;
    }
    if (f->is_ptp)
        return ZT_CHECK_PASS;
    if (memcmp(obs, f->data, len - 4) != 0) {
        snprintf(msg, (size_t)msg_len, "frame %d truncated at MAX_SDU %d on port %d: bytes differ from the input",
                 f->id, limit, port);
        return ZT_CHECK_MISMATCH;
    }
    uint32_t fcs = ~zt_model_crc32_c(obs, len - 4);
    uint32_t seen = obs[len - 4] | (obs[len - 3] << 8) | (obs[len - 2] << 16) | ((uint32_t)obs[len - 1] << 24);
    if (seen != fcs) {
        snprintf(msg, (size_t)msg_len,
                 "frame %d truncated at MAX_SDU %d on port %d: FCS 0x%08x, expected the inverted CRC 0x%08x", f->id,
                 limit, port, seen, fcs);
        return ZT_CHECK_MISMATCH;
    }
    if (tx_er) {
        snprintf(msg, (size_t)msg_len, "frame %d truncated on port %d sent with tx_er", f->id, port);
        return ZT_CHECK_MISMATCH;
    }
    return ZT_CHECK_PASS;
}

/* ----------------------------------------------------------------------------
 * Results
 * ---------------------------------------------------------------------------- */

const char *zt_gcl_model_message(void)
{
    return gcl.msg;
}

void zt_gcl_model_stats(int *checked, int *overruns, long long *worst_end_ns)
{
    *checked = (int)gcl.checked;
    *overruns = (int)gcl.overruns;
    *worst_end_ns = gcl.worst_end_ns == INT64_MAX ? -1 : gcl.worst_end_ns;
}
