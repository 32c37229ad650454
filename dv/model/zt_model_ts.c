/* ============================================================================
 * zt_model_ts.c : two-step table reference model
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "zt_model_ts.h"

/* ----------------------------------------------------------------------------
 * Sizes, registers and limits
 * ---------------------------------------------------------------------------- */

#define TS_SETS             64
#define TS_WAYS             4
#define TS_SLOTS            12
#define TS_FRAME_SLOTS      65536
#define TS_PENDING          4096
#define TS_GHOSTS           1024
#define TS_LOOKUPS          4096

#define TS_REG_CTRL         0x5000u
#define TS_REG_AGE_TICK     0x5004u

#define TS_CYCLE_FS         16000000LL
#define TS_EPOCH_CYCLES     2048LL
#define TS_SWEEP_CYCLES     7424LL
#define TS_MARGIN_FS        (64 * TS_CYCLE_FS)
#define TS_BYTE_FS          8000000LL

/* Design time of an insert around the event's egress SFD: the MAC commits up
 * to 7 cycles ahead of the SFD, requests 8 cycles after the commit and is
 * granted within 26 cycles, widened by two cycles each side */
#define TS_INSERT_EARLY_FS  (8 * TS_CYCLE_FS)
#define TS_INSERT_LATE_FS   (36 * TS_CYCLE_FS)

/* An ingress Delay_Resp removes its entry after PTP byte 54 arrives, within
 * the receive pipeline and the 31 cycles of its lookup */
#define TS_DRESP_BYTE       54
#define TS_DRESP_LATE_FS    (64 * TS_CYCLE_FS)

/* A pending insert is forgotten after this long, because its event copy may
 * have been dropped without the model knowing */
#define TS_PENDING_LIFE_FS  (5000000LL * 1000000LL)

/* A Follow_Up or Delay_Resp is looked up within this time of its ingress,
 * which bounds how far ahead aging must be sure. Tests may shorten it. */
#define TS_LOOKUP_AHEAD_FS  (3000000LL * 1000000LL)

#define TS_CORR_LIMIT_NS    16.0
#define TS_STAMP_LIMIT_NS   (4.0 + 0.005 + 1.0 / 32768.0)

#define TS_HIT              1
#define TS_MISS             2
#define TS_UNSURE           3

#define TS_MSG_FOLLOW_UP    0x8
#define TS_MSG_DELAY_RESP   0x9

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */

typedef struct {
    int      is_dreq;
    int      domain;
    uint8_t  port_id[10];
    int      seq_id;
    int      port;
} ts_key_t;

typedef struct {
    int      valid;
    ts_key_t key;
    int64_t  units;        /* predicted VALUE, 2^-16 ns */
    double   true_ns;      /* residence on grandmaster time, plus LD */
    double   counter_ns;   /* the same on the counters */
    int64_t  aging_at;     /* aging clock at the insert */
    int64_t  insert_lo;    /* design time of the insert, as a window */
    int64_t  insert_hi;
    int      maybe;        /* insert into a set that may have been full */
} ts_entry_t;

/* An entry the model has removed, which the design may still hold until then */
typedef struct {
    int      valid;
    ts_key_t key;
    int64_t  until_fs;
} ts_ghost_t;

typedef struct {
    int      valid;
    int      id;
    int      in_port;
    int      tc;
    ts_key_t key;
    int      set;
    int      sure;
    int64_t  time_fs;
} ts_pending_t;

/* A Follow_Up copy looked up by its lane at some time before its SFD */
typedef struct {
    int      valid;
    int      id;
    int      in_port;
    int      admitted;     /* the copy leaves unless the lookup misses */
    ts_key_t key;
    int64_t  time_fs;
} ts_lookup_t;

typedef struct {
    int      valid;
    int      id;
    int      mode;
    int      outcome[ZT_MODEL_PORTS];
    int      left_mask;     /* ports whose event insert was taken */
    ts_entry_t found;       /* Delay_Resp: entry found at ingress */
} ts_frame_t;

static int          ts_on;
/* Ways 0 to 3 mirror the RAM. Further slots hold inserts that the design may
 * have refused while the model still holds every way. */
static ts_entry_t   ts_table[TS_SETS][TS_SLOTS];
static ts_pending_t ts_pending[TS_PENDING];
static ts_ghost_t   ts_ghosts[TS_GHOSTS];
static int          ts_ghost_next;
static ts_lookup_t  ts_lookups[TS_LOOKUPS];
static ts_frame_t   ts_frames[TS_FRAME_SLOTS];

static int          ts_age_en;
static int          ts_age_limit;
static int          ts_age_tick;
static int64_t      ts_aging_base;
static int64_t      ts_aging_since;
static int64_t      ts_lookahead_fs = TS_LOOKUP_AHEAD_FS;

static long         ts_miss_lo[ZT_MODEL_PORTS];
static long         ts_miss_hi[ZT_MODEL_PORTS];
static long         ts_full_lo;
static long         ts_full_hi;
static long         ts_aged_lo;
static long         ts_undecided;

static long         ts_stat_count;
static double       ts_stat_sum;
static double       ts_stat_max;
static double       ts_stat_stamp;
static double       ts_stat_residence;
static long         ts_stat_hits;
static long         ts_stat_misses;

/* ----------------------------------------------------------------------------
 * Keys and hash
 * ---------------------------------------------------------------------------- */

static void ts_key_of(const zt_model_frame_t *f, const zt_ptp_info_t *info, int port,
                      ts_key_t *key)
{
    const uint8_t *ptp = f->data + info->ptp_offset;
    memset(key, 0, sizeof(*key));
    key->is_dreq = info->msg_type == ZT_PTP_DELAY_REQ || info->msg_type == ZT_PTP_DELAY_RESP;
    key->domain  = ptp[4];
    if (info->msg_type == ZT_PTP_DELAY_RESP)
        memcpy(key->port_id, ptp + 44, 10);
    else
        memcpy(key->port_id, ptp + 20, 10);
    key->seq_id = info->sequence_id;
    key->port   = port;
}

static int ts_key_equal(const ts_key_t *a, const ts_key_t *b)
{
    return a->is_dreq == b->is_dreq && a->domain == b->domain && a->seq_id == b->seq_id &&
           a->port == b->port && memcmp(a->port_id, b->port_id, 10) == 0;
}

/* H folds the source, the 90-bit vector {1'b0, IS_DREQ, DOMAIN, PORT_ID[79:0]},
 * by XOR of its fifteen 6-bit slices. SEQ_ID[15:3] and PORT[3] are left out. */
static int ts_source_hash(const ts_key_t *key)
{
    uint8_t bits[90];
    int     pos = 0;

    for (int byte = 9; byte >= 0; byte--)
        for (int i = 0; i < 8; i++)
            bits[pos++] = (uint8_t)((key->port_id[byte] >> i) & 1);
    for (int i = 0; i < 8; i++)
        bits[pos++] = (uint8_t)((key->domain >> i) & 1);
    bits[pos++] = (uint8_t)(key->is_dreq & 1);
    bits[pos++] = 0;

    int hash = 0;
    for (int slice = 0; slice < 15; slice++) {
        int value = 0;
        for (int i = 0; i < 6; i++)
            value |= bits[6 * slice + i] << i;
        hash ^= value;
    }
    return hash;
}

static int ts_hash(const ts_key_t *key)
{
    return (((key->seq_id & 7) << 3) | (key->port & 7)) ^ ts_source_hash(key);
}

static int ts_same_source(const ts_key_t *a, const ts_key_t *b)
{
    return a->is_dreq == b->is_dreq && a->domain == b->domain && memcmp(a->port_id, b->port_id, 10) == 0;
}

/* ----------------------------------------------------------------------------
 * Aging windows
 *
 * The epoch phase is not visible, so an entry is sure to be present while
 * less than AGE_LIMIT epochs of enabled aging have passed since its insert,
 * and sure to be gone once AGE_LIMIT + 1 epochs and a full sweep have passed.
 * ---------------------------------------------------------------------------- */

static int64_t ts_aging_clock(int64_t t)
{
    return ts_aging_base + (ts_age_en ? t - ts_aging_since : 0);
}

static int64_t ts_epoch_fs(void)
{
    int tick = ts_age_tick ? ts_age_tick : 1;
    return (int64_t)tick * TS_EPOCH_CYCLES * TS_CYCLE_FS;
}

/* 0 present, 1 uncertain, 2 gone */
static int ts_age_state(const ts_entry_t *e, int64_t t)
{
    int64_t elapsed = ts_aging_clock(t) - e->aging_at;
    int64_t epoch   = ts_epoch_fs();
    if (elapsed < (int64_t)ts_age_limit * epoch - TS_MARGIN_FS)
        return 0;
    if (elapsed > (int64_t)(ts_age_limit + 1) * epoch + TS_SWEEP_CYCLES * TS_CYCLE_FS + TS_MARGIN_FS)
        return 2;
    return 1;
}

/* Remove entries that are sure to have aged out */
static void ts_age_sweep(int64_t t)
{
    for (int s = 0; s < TS_SETS; s++)
        for (int w = 0; w < TS_SLOTS; w++)
            if (ts_table[s][w].valid && ts_age_state(&ts_table[s][w], t) == 2) {
                ts_table[s][w].valid = 0;
                ts_aged_lo++;
            }
}

/* ----------------------------------------------------------------------------
 * Reset and registers
 * ---------------------------------------------------------------------------- */

void zt_model_ts_reset(int64_t time_fs)
{
    memset(ts_table, 0, sizeof(ts_table));
    memset(ts_pending, 0, sizeof(ts_pending));
    memset(ts_ghosts, 0, sizeof(ts_ghosts));
    memset(ts_lookups, 0, sizeof(ts_lookups));
    memset(ts_frames, 0, sizeof(ts_frames));
    ts_ghost_next  = 0;
    memset(ts_miss_lo, 0, sizeof(ts_miss_lo));
    memset(ts_miss_hi, 0, sizeof(ts_miss_hi));
    ts_full_lo     = 0;
    ts_full_hi     = 0;
    ts_aged_lo     = 0;
    ts_undecided   = 0;
    ts_age_en      = 1;
    ts_age_limit   = 0x10;
    ts_age_tick    = 0x200;
    ts_aging_base  = 0;
    ts_aging_since = time_fs;
}

void zt_model_ts_reg_write(uint32_t addr, uint32_t data, int64_t time_fs)
{
    if (addr == TS_REG_CTRL) {
        int en = (int)(data & 1);
        ts_aging_base  = ts_aging_clock(time_fs);
        ts_aging_since = time_fs;
        ts_age_en      = en;
        ts_age_limit   = (int)((data >> 8) & 0x7F);
    } else if (addr == TS_REG_AGE_TICK) {
        ts_age_tick = (int)(data & 0xFFFF);
    }
}

/* ----------------------------------------------------------------------------
 * Table access
 * ---------------------------------------------------------------------------- */

static ts_entry_t *ts_find(const ts_key_t *key, int64_t t)
{
    int set = ts_hash(key);
    ts_age_sweep(t);
    for (int w = 0; w < TS_SLOTS; w++)
        if (ts_table[set][w].valid && ts_key_equal(&ts_table[set][w].key, key))
            return &ts_table[set][w];
    return NULL;
}

static void ts_set_counts(int set, int64_t t, int *present, int *unsure)
{
    *present = 0;
    *unsure  = 0;
    for (int w = 0; w < TS_SLOTS; w++) {
        if (!ts_table[set][w].valid)
            continue;
        if (ts_age_state(&ts_table[set][w], t) == 0 && !ts_table[set][w].maybe)
            (*present)++;
        else
            (*unsure)++;
    }
}

static int ts_pending_in_set(int set, int64_t t)
{
    int n = 0;
    for (int i = 0; i < TS_PENDING; i++)
        if (ts_pending[i].valid && ts_pending[i].set == set &&
            t - ts_pending[i].time_fs < TS_PENDING_LIFE_FS)
            n++;
    return n;
}

/* Events not yet seen that may insert into a set before an event leaving port
 * at tc. A queue sends in order, so what still waits in the event's own
 * queue inserts after it. Every other port has at most one frame under way
 * and may start one more within the insert's window. */
static int ts_pending_before(int set, int port, int tc, int64_t t)
{
    int per_port[ZT_MODEL_PORTS] = {0};
    int n = 0;
    for (int i = 0; i < TS_PENDING; i++) {
        const ts_pending_t *p = &ts_pending[i];
        if (!p->valid || p->set != set || t - p->time_fs >= TS_PENDING_LIFE_FS)
            continue;
        if (p->key.port == port && p->tc == tc)
            continue;
        if (per_port[p->key.port] < 2) {
            per_port[p->key.port]++;
            n++;
        }
    }
    return n;
}

static ts_pending_t *ts_pending_find(const ts_key_t *key, int64_t t)
{
    for (int i = 0; i < TS_PENDING; i++)
        if (ts_pending[i].valid && t - ts_pending[i].time_fs < TS_PENDING_LIFE_FS &&
            ts_key_equal(&ts_pending[i].key, key))
            return &ts_pending[i];
    return NULL;
}

static void ts_pending_add(int id, int in_port, int tc, const ts_key_t *key, int sure, int64_t t)
{
    int slot = -1;
    for (int i = 0; i < TS_PENDING; i++) {
        if (!ts_pending[i].valid || t - ts_pending[i].time_fs >= TS_PENDING_LIFE_FS) {
            slot = i;
            break;
        }
    }
    if (slot < 0)
        return;
    ts_pending[slot].valid   = 1;
    ts_pending[slot].id      = id;
    ts_pending[slot].in_port = in_port;
    ts_pending[slot].tc      = tc;
    ts_pending[slot].key     = *key;
    ts_pending[slot].set     = ts_hash(key);
    ts_pending[slot].sure    = sure;
    ts_pending[slot].time_fs = t;
}

static void ts_pending_drop(int id, int port)
{
    for (int i = 0; i < TS_PENDING; i++)
        if (ts_pending[i].valid && ts_pending[i].id == id && ts_pending[i].key.port == port)
            ts_pending[i].valid = 0;
}

static void ts_ghost_add(const ts_key_t *key, int64_t until_fs)
{
    ts_ghosts[ts_ghost_next].valid    = 1;
    ts_ghosts[ts_ghost_next].key      = *key;
    ts_ghosts[ts_ghost_next].until_fs = until_fs;
    ts_ghost_next = (ts_ghost_next + 1) % TS_GHOSTS;
}

static int ts_ghosts_in_set(int set, int64_t after_fs)
{
    int n = 0;
    for (int i = 0; i < TS_GHOSTS; i++)
        if (ts_ghosts[i].valid && ts_hash(&ts_ghosts[i].key) == set && ts_ghosts[i].until_fs > after_fs)
            n++;
    return n;
}

/* ----------------------------------------------------------------------------
 * Load rule
 *
 * At most four sources with live entries, each within eight consecutive
 * sequenceIds, never fill a set, because one source puts each (SEQ_ID[2:0],
 * PORT[2:0]) into a set of its own. Every entry the design may still hold or
 * may yet insert is counted: the table's ways and extra slots, removed entries
 * that may linger, and pending inserts.
 * ---------------------------------------------------------------------------- */

#define TS_LOAD_SOURCES     4
#define TS_LOAD_SEQ_SPAN    8
#define TS_LOAD_KEYS        (TS_SETS * TS_SLOTS + TS_GHOSTS + TS_PENDING + 1)

static const ts_key_t *ts_load_keys[TS_LOAD_KEYS];

static int ts_seq_near(int a, int b)
{
    int diff = (a - b) & 0xFFFF;
    return diff < TS_LOAD_SEQ_SPAN || diff > 0x10000 - TS_LOAD_SEQ_SPAN;
}

static int ts_load_holds(const ts_key_t *extra, int64_t after_fs, int64_t t)
{
    const ts_key_t *sources[TS_LOAD_SOURCES];
    int             source_count = 0;
    int             n = 0;

    for (int s = 0; s < TS_SETS; s++)
        for (int w = 0; w < TS_SLOTS; w++)
            if (ts_table[s][w].valid)
                ts_load_keys[n++] = &ts_table[s][w].key;
    for (int i = 0; i < TS_GHOSTS; i++)
        if (ts_ghosts[i].valid && ts_ghosts[i].until_fs > after_fs)
            ts_load_keys[n++] = &ts_ghosts[i].key;
    for (int i = 0; i < TS_PENDING; i++)
        if (ts_pending[i].valid && t - ts_pending[i].time_fs < TS_PENDING_LIFE_FS)
            ts_load_keys[n++] = &ts_pending[i].key;
    if (extra)
        ts_load_keys[n++] = extra;

    for (int i = 0; i < n; i++) {
        int known = 0;
        for (int j = 0; j < source_count && !known; j++)
            known = ts_same_source(ts_load_keys[i], sources[j]);
        if (known)
            continue;
        if (source_count == TS_LOAD_SOURCES)
            return 0;
        sources[source_count++] = ts_load_keys[i];
    }

    /* Two entries of one key would share a set too */
    for (int i = 0; i < n; i++)
        for (int j = i + 1; j < n; j++) {
            const ts_key_t *a = ts_load_keys[i];
            const ts_key_t *b = ts_load_keys[j];
            if (!ts_same_source(a, b))
                continue;
            if (!ts_seq_near(a->seq_id, b->seq_id) || (a->seq_id == b->seq_id && a->port == b->port))
                return 0;
        }
    return 1;
}

static void ts_lookup_add(int id, int in_port, int admitted, const ts_key_t *key, int64_t t)
{
    for (int i = 0; i < TS_LOOKUPS; i++) {
        if (!ts_lookups[i].valid || t - ts_lookups[i].time_fs >= TS_PENDING_LIFE_FS) {
            ts_lookups[i].valid    = 1;
            ts_lookups[i].id       = id;
            ts_lookups[i].in_port  = in_port;
            ts_lookups[i].admitted = admitted;
            ts_lookups[i].key      = *key;
            ts_lookups[i].time_fs = t;
            return;
        }
    }
}

static void ts_lookup_drop(int id, int port)
{
    for (int i = 0; i < TS_LOOKUPS; i++)
        if (ts_lookups[i].valid && ts_lookups[i].id == id && ts_lookups[i].key.port == port)
            ts_lookups[i].valid = 0;
}

static int ts_lookup_waiting(const ts_key_t *key, int64_t t)
{
    for (int i = 0; i < TS_LOOKUPS; i++)
        if (ts_lookups[i].valid && t - ts_lookups[i].time_fs < TS_PENDING_LIFE_FS &&
            ts_key_equal(&ts_lookups[i].key, key))
            return 1;
    return 0;
}

/* PTP frames of one ingress port share its PTP_TC, so they leave an egress
 * port in ingress order. A copy from the same ingress port that left before
 * this one and was not seen never leaves: its event inserted nothing, and a
 * Follow_Up copy that could only have been lost to a miss shows that its
 * uncertain entry was never stored. */
static void ts_resolve(int port, int in_port, int id)
{
    for (int i = 0; i < TS_PENDING; i++)
        if (ts_pending[i].valid && ts_pending[i].key.port == port && ts_pending[i].in_port == in_port &&
            ts_pending[i].id < id)
            ts_pending[i].valid = 0;

    for (int i = 0; i < TS_LOOKUPS; i++) {
        ts_lookup_t *l = &ts_lookups[i];
        if (!l->valid || l->key.port != port || l->in_port != in_port || l->id >= id)
            continue;
        l->valid = 0;
        if (!l->admitted)
            continue;
        int set = ts_hash(&l->key);
        for (int w = 0; w < TS_SLOTS; w++)
            if (ts_table[set][w].valid && ts_table[set][w].maybe && ts_key_equal(&ts_table[set][w].key, &l->key)) {
                ts_table[set][w].valid = 0;
                break;
            }
    }
}

/* Whether an entry inserted now lives until the lookup */
static int ts_lives_ahead(void)
{
    if (!ts_age_en)
        return 1;
    return (int64_t)ts_age_limit * ts_epoch_fs() - TS_MARGIN_FS > ts_lookahead_fs;
}

/* ----------------------------------------------------------------------------
 * Ingress
 * ---------------------------------------------------------------------------- */

static int ts_gm_port_value;

static int ts_gm_port(void)
{
    return ts_gm_port_value;
}

static int ts_is_lookup(const zt_ptp_info_t *info)
{
    return info->msg_type == TS_MSG_FOLLOW_UP || info->msg_type == TS_MSG_DELAY_RESP;
}

static int ts_follow_outcome(const ts_key_t *key, int64_t t)
{
    ts_entry_t *e = ts_find(key, t);
    if (e) {
        if (e->maybe)
            return TS_UNSURE;
        if (!ts_age_en)
            return TS_HIT;
        return ts_age_state(e, t + ts_lookahead_fs) == 0 ? TS_HIT : TS_UNSURE;
    }

    ts_pending_t *p = ts_pending_find(key, t);
    if (!p)
        return TS_MISS;

    /* The event's copies after admission and receive errors */
    int must, may, tc, flags;
    zt_model_dest(p->id, &must, &may, &tc, &flags);
    if (!((must | may) & (1 << key->port)))
        return TS_MISS;
    if (!(must & (1 << key->port)))
        return TS_UNSURE;
    int present, unsure;
    ts_set_counts(p->set, t, &present, &unsure);
    int fits = present + unsure + ts_pending_in_set(p->set, t) + ts_ghosts_in_set(p->set, t) <= TS_WAYS ||
               ts_load_holds(NULL, t - TS_INSERT_LATE_FS, t);
    if (p->sure && fits && ts_lives_ahead())
        return TS_HIT;
    return TS_UNSURE;
}

void zt_model_ts_ingress(zt_model_frame_t *f, const zt_ptp_info_t *info, int action, int mode)
{
    ts_frame_t *slot = &ts_frames[(unsigned)f->id % TS_FRAME_SLOTS];
    int64_t     t    = f->sfd_fs;
    int         two_step = (mode & ZT_PTP_MODE_TWO_STEP) != 0;

    memset(slot, 0, sizeof(*slot));
    if (!ts_on)
        return;
    slot->valid = 1;
    slot->id    = f->id;
    slot->mode  = mode;

    /* Events that insert, one pending insert per copy */
    if (action == ZT_PTP_ACT_TWO_STEP) {
        for (int p = 0; p < ZT_MODEL_HOST; p++) {
            int bit = 1 << p;
            if (!((f->must | f->may) & bit))
                continue;
            if (info->msg_type == ZT_PTP_DELAY_REQ && p != ts_gm_port())
                continue;
            ts_key_t key;
            ts_key_of(f, info, p, &key);
            ts_pending_add(f->id, f->in_port, f->tc, &key, (f->must & bit) != 0, t);
        }
        return;
    }

    if (!ts_is_lookup(info) || action == ZT_PTP_ACT_DISCARD || action == ZT_PTP_ACT_TERMINATE)
        return;

    /* Delay_Resp, one lookup at ingress with the ingress port */
    if (info->msg_type == TS_MSG_DELAY_RESP) {
        ts_key_t key;
        int      outcome;
        int64_t  lookup_fs = t + (int64_t)(info->ptp_offset + TS_DRESP_BYTE) * TS_BYTE_FS;
        ts_key_of(f, info, f->in_port, &key);
        ts_entry_t *e = ts_find(&key, t);
        if (f->err_kind != ZT_ERR_NONE && f->err_pos <= info->ptp_offset + TS_DRESP_BYTE) {
            outcome = TS_MISS;
        } else if (e) {
            outcome = (e->maybe || ts_age_state(e, lookup_fs + TS_DRESP_LATE_FS) != 0) ? TS_UNSURE : TS_HIT;
            slot->found = *e;
            e->valid = 0;
            ts_ghost_add(&key, lookup_fs + TS_DRESP_LATE_FS);
        } else {
            outcome = ts_pending_find(&key, t) ? TS_UNSURE : TS_MISS;
        }
        for (int p = 0; p < ZT_MODEL_PORTS; p++)
            slot->outcome[p] = outcome;
    } else {
        for (int p = 0; p < ZT_MODEL_PORTS; p++) {
            ts_key_t key;
            if (!((f->must | f->may) & (1 << p)))
                continue;
            ts_key_of(f, info, p, &key);
            slot->outcome[p] = p == ZT_MODEL_HOST ? TS_MISS : ts_follow_outcome(&key, t);
            if (slot->outcome[p] != TS_MISS)
                ts_lookup_add(f->id, f->in_port, two_step && (f->must & (1 << p)), &key, t);
        }
    }

    for (int p = 0; p < ZT_MODEL_PORTS; p++)
        if (((f->must | f->may) & (1 << p)) && slot->outcome[p] == TS_UNSURE)
            ts_undecided++;

    /* Two-step mode drops a copy on a miss */
    if (two_step) {
        for (int p = 0; p < ZT_MODEL_PORTS; p++) {
            int bit = 1 << p;
            if (!((f->must | f->may) & bit))
                continue;
            if (slot->outcome[p] == TS_MISS) {
                f->must &= ~bit;
                f->may &= ~bit;
                ts_miss_lo[p]++;
                ts_miss_hi[p]++;
            } else if (slot->outcome[p] == TS_UNSURE) {
                if (f->must & bit) {
                    f->must &= ~bit;
                    f->may |= bit;
                }
                ts_miss_hi[p]++;
            }
        }
    }
}

/* ----------------------------------------------------------------------------
 * Event egress: the insert
 * ---------------------------------------------------------------------------- */

void zt_model_ts_event_left(const zt_model_frame_t *f, const zt_ptp_info_t *info, int port,
                            int64_t sfd_fs, double true_ns, double counter_ns, int64_t units)
{
    ts_frame_t *slot = &ts_frames[(unsigned)f->id % TS_FRAME_SLOTS];
    ts_key_t    key;

    if (!ts_on || !slot->valid || slot->id != f->id || port >= ZT_MODEL_HOST)
        return;
    if (slot->left_mask & (1 << port))
        return;
    slot->left_mask |= 1 << port;
    ts_resolve(port, f->in_port, f->id);
    if (info->msg_type == ZT_PTP_DELAY_REQ && port != ts_gm_port())
        return;

    ts_key_of(f, info, port, &key);
    ts_pending_drop(f->id, port);
    ts_age_sweep(sfd_fs);

    /* Ways that the design surely or possibly holds when the insert is granted.
     * The model sees events at the end of their frames, so a way removed or
     * filled close to the insert, or awaiting a lookup, is counted as unsure. */
    int64_t insert_lo = sfd_fs - TS_INSERT_EARLY_FS;
    int64_t insert_hi = sfd_fs + TS_INSERT_LATE_FS;
    int     set       = ts_hash(&key);
    int     sure      = 0;
    int     unsure    = 0;
    for (int w = 0; w < TS_SLOTS; w++) {
        const ts_entry_t *other = &ts_table[set][w];
        if (!other->valid || other->insert_lo >= insert_hi)
            continue;
        if (other->maybe || other->insert_hi > insert_lo || ts_age_state(other, sfd_fs) != 0 ||
            ts_lookup_waiting(&other->key, sfd_fs))
            unsure++;
        else
            sure++;
    }
    unsure += ts_ghosts_in_set(set, insert_lo) + ts_pending_before(set, port, f->tc, sfd_fs);

    if (sure >= TS_WAYS) {
        ts_full_lo++;
        ts_full_hi++;
        return;
    }
    int maybe = sure + unsure >= TS_WAYS && !ts_load_holds(&key, insert_lo, sfd_fs);
    if (maybe) {
        ts_full_hi++;
        ts_undecided++;
    }

    int way = -1;
    for (int w = 0; w < TS_SLOTS && way < 0; w++)
        if (!ts_table[set][w].valid)
            way = w;
    if (way < 0)
        return;

    ts_entry_t *e = &ts_table[set][way];
    e->valid      = 1;
    e->key        = key;
    e->units      = units;
    e->true_ns    = true_ns;
    e->counter_ns = counter_ns;
    e->aging_at   = ts_aging_clock(sfd_fs);
    e->insert_lo  = insert_lo;
    e->insert_hi  = insert_hi;
    e->maybe      = maybe;
}

/* ----------------------------------------------------------------------------
 * Follow_Up and Delay_Resp egress
 * ---------------------------------------------------------------------------- */

int zt_model_ts_owns(const zt_model_frame_t *f, const zt_ptp_info_t *info)
{
    const ts_frame_t *slot = &ts_frames[(unsigned)f->id % TS_FRAME_SLOTS];
    return ts_on && slot->valid && slot->id == f->id && ts_is_lookup(info);
}

static uint64_t ts_get64(const uint8_t *p)
{
    uint64_t value = 0;
    for (int i = 0; i < 8; i++)
        value = (value << 8) | p[i];
    return value;
}

static int ts_fcs_state(const uint8_t *frame, int len)
{
    uint32_t fcs  = zt_ptp_crc32_c(frame, len - 4);
    uint32_t seen = 0;
    for (int i = 0; i < 4; i++)
        seen |= (uint32_t)frame[len - 4 + i] << (8 * i);
    if (seen == fcs)
        return 1;
    if (seen == ~fcs)
        return 2;
    return 0;
}

/* Bytes other than correctionField, the UDP checksum, the IPv6 compensation
 * bytes and the FCS must be the input's */
static int ts_same_bytes(const zt_model_frame_t *f, const zt_ptp_info_t *info, const uint8_t *obs,
                         int edited)
{
    int corr = info->ptp_offset + 8;
    int udp  = edited && info->encap == ZT_PTP_ENCAP_IPV4 ? info->udp_offset + 6 : -10;
    int comp = edited && info->encap == ZT_PTP_ENCAP_IPV6 ? info->ptp_offset + info->msg_length : -10;
    for (int i = 0; i < f->len - 4; i++) {
        if (edited && i >= corr && i < corr + 8)
            continue;
        if (i == udp || i == udp + 1 || i == comp || i == comp + 1)
            continue;
        if (obs[i] != f->data[i])
            return i;
    }
    return -1;
}

int zt_model_ts_check(const zt_model_frame_t *f, const zt_ptp_info_t *info, int port,
                      const uint8_t *obs, int len, int64_t sfd_fs, int tx_er, int pcap,
                      char *msg, int msg_len)
{
    ts_frame_t *slot     = &ts_frames[(unsigned)f->id % TS_FRAME_SLOTS];
    int         two_step = (slot->mode & ZT_PTP_MODE_TWO_STEP) != 0;
    int         bad      = f->bad_fcs || tx_er;
    int         roomless = info->encap == ZT_PTP_ENCAP_IPV6 && !info->comp_room;
    ts_entry_t  entry;
    int         have     = 0;
    int         unsure   = 0;

    if (len != f->len)
        return ZT_CHECK_OTHER;

    /* The entry this copy may take */
    memset(&entry, 0, sizeof(entry));
    if (info->msg_type == TS_MSG_DELAY_RESP) {
        if (slot->outcome[port] == TS_HIT || slot->outcome[port] == TS_UNSURE) {
            entry  = slot->found;
            have   = entry.valid;
            unsure = slot->outcome[port] == TS_UNSURE;
        }
    } else if (port < ZT_MODEL_HOST) {
        ts_key_t key;
        ts_key_of(f, info, port, &key);
        ts_entry_t *e = ts_find(&key, sfd_fs);
        if (e) {
            entry  = *e;
            have   = 1;
            unsure = e->maybe || ts_age_state(e, sfd_fs) != 0;
        }
    }

    uint64_t in_corr   = (uint64_t)info->correction;
    uint64_t seen_corr = ts_get64(obs + info->ptp_offset + 8);
    int      changed   = seen_corr != in_corr;
    int      corrected = have && !roomless && (changed || !unsure);

    /* Take the entry out of the table once the copy shows the lookup hit. The
     * lane removed it before the copy's SFD. */
    if (port < ZT_MODEL_HOST)
        ts_resolve(port, f->in_port, f->id);
    if (info->msg_type == TS_MSG_FOLLOW_UP)
        ts_lookup_drop(f->id, port);
    if (have && info->msg_type == TS_MSG_FOLLOW_UP && (corrected || two_step || roomless || !unsure)) {
        ts_key_t key;
        ts_key_of(f, info, port, &key);
        ts_entry_t *e = ts_find(&key, sfd_fs);
        if (e) {
            e->valid = 0;
            ts_ghost_add(&key, sfd_fs);
        }
    } else if (have && info->msg_type == TS_MSG_FOLLOW_UP && unsure && !changed) {
        /* one-step copy sent unchanged: the entry had aged */
        ts_key_t key;
        ts_key_of(f, info, port, &key);
        ts_entry_t *e = ts_find(&key, sfd_fs);
        if (e) {
            e->valid = 0;
            ts_aged_lo++;
            ts_ghost_add(&key, sfd_fs);
        }
    }

    if (!have && two_step) {
        snprintf(msg, (size_t)msg_len,
                 "PTP type %d seq %u: copy sent on port %d in two-step mode with no table entry",
                 info->msg_type, info->sequence_id, port);
        return ZT_CHECK_MISMATCH;
    }

    int fcs_ok = ts_fcs_state(obs, len) == (bad ? 2 : 1);
    int udp    = 0;
    if (info->encap == ZT_PTP_ENCAP_IPV4)
        udp = corrected ? 2 : 1;
    else if (info->encap == ZT_PTP_ENCAP_IPV6)
        udp = 1;

    if (!corrected) {
        if (pcap >= 0)
            zt_pcap_write(pcap, obs, len, (long long)(sfd_fs / 1000), port, info->msg_type,
                          info->sequence_id, ZT_PTP_ACT_GENERAL, (long long)in_corr,
                          (long long)seen_corr, bad ? 2 : 1, udp);
        int diff = ts_same_bytes(f, info, obs, 0);
        ts_stat_misses++;
        if (diff >= 0 || !fcs_ok) {
            snprintf(msg, (size_t)msg_len, "PTP type %d seq %u port %d: expected unchanged (%s), %s",
                     info->msg_type, info->sequence_id, port, have ? "no room" : "table miss",
                     !fcs_ok ? "FCS polarity wrong" : "bytes differ");
            return ZT_CHECK_MISMATCH;
        }
        return ZT_CHECK_PASS;
    }

    if (pcap >= 0)
        zt_pcap_write(pcap, obs, len, (long long)(sfd_fs / 1000), port, info->msg_type,
                      info->sequence_id, ZT_PTP_ACT_CORRECT, (long long)(in_corr + (uint64_t)entry.units),
                      (long long)seen_corr, bad ? 2 : 1, udp);

    ts_stat_hits++;
    double added    = (double)(int64_t)(seen_corr - in_corr) / 65536.0;
    double error_ns = added - entry.true_ns;
    double stamp_ns = added - entry.counter_ns;
    ts_stat_count++;
    ts_stat_sum += error_ns;
    if (fabs(error_ns) > ts_stat_max)
        ts_stat_max = fabs(error_ns);
    if (fabs(stamp_ns) > ts_stat_stamp)
        ts_stat_stamp = fabs(stamp_ns);
    if (entry.true_ns > ts_stat_residence)
        ts_stat_residence = entry.true_ns;

    int diff = ts_same_bytes(f, info, obs, 1);
    if (diff >= 0) {
        snprintf(msg, (size_t)msg_len, "PTP type %d seq %u port %d: byte %d differs", info->msg_type,
                 info->sequence_id, port, diff);
        return ZT_CHECK_MISMATCH;
    }
    if (!fcs_ok) {
        snprintf(msg, (size_t)msg_len, "PTP type %d seq %u port %d: FCS polarity wrong (bad %d)",
                 info->msg_type, info->sequence_id, port, bad);
        return ZT_CHECK_MISMATCH;
    }
    if (info->encap == ZT_PTP_ENCAP_IPV4 && (obs[info->udp_offset + 6] | obs[info->udp_offset + 7])) {
        snprintf(msg, (size_t)msg_len, "PTP type %d seq %u port %d: IPv4 UDP checksum not zeroed",
                 info->msg_type, info->sequence_id, port);
        return ZT_CHECK_MISMATCH;
    }
    if (info->encap == ZT_PTP_ENCAP_IPV6 && zt_ptp_udp_valid_c(obs, len, info) != 1) {
        snprintf(msg, (size_t)msg_len, "PTP type %d seq %u port %d: IPv6 UDP checksum invalid",
                 info->msg_type, info->sequence_id, port);
        return ZT_CHECK_MISMATCH;
    }
    if (fabs(error_ns) > TS_CORR_LIMIT_NS || fabs(stamp_ns) > TS_STAMP_LIMIT_NS) {
        snprintf(msg, (size_t)msg_len,
                 "PTP type %d seq %u port %d->%d: two-step correction %.3f ns, event residence "
                 "%.3f ns, counters give %.3f ns", info->msg_type, info->sequence_id, f->in_port,
                 port, added, entry.true_ns, entry.counter_ns);
        return ZT_CHECK_MISMATCH;
    }
    return ZT_CHECK_PASS;
}

/* ----------------------------------------------------------------------------
 * DPI-C entry points
 * ---------------------------------------------------------------------------- */

void zt_ts_enable(int on)
{
    ts_on = on;
}

/* The testbench mirrors the grandmaster port here when it writes it */
void zt_ts_gm_port(int port)
{
    ts_gm_port_value = port;
}

void zt_ts_lookahead(long long time_fs)
{
    ts_lookahead_fs = time_fs;
}

int zt_ts_set_of(int is_dreq, int domain, const unsigned char *port_id, int seq_id, int port)
{
    ts_key_t key;
    memset(&key, 0, sizeof(key));
    key.is_dreq = is_dreq;
    key.domain  = domain & 0xFF;
    memcpy(key.port_id, port_id, 10);
    key.seq_id  = seq_id & 0xFFFF;
    key.port    = port & 0xF;
    return ts_hash(&key);
}

void zt_ts_stats(int *count, double *max_ns, double *mean_ns, double *stamp_ns,
                 double *residence_ns, int *hits, int *misses)
{
    *residence_ns = ts_stat_residence;
    *count    = (int)ts_stat_count;
    *max_ns   = ts_stat_max;
    *mean_ns  = ts_stat_count ? ts_stat_sum / (double)ts_stat_count : 0.0;
    *stamp_ns = ts_stat_stamp;
    *hits     = (int)ts_stat_hits;
    *misses   = (int)ts_stat_misses;
}

/* Inserts and lookups left undecided since the last reset */
int zt_ts_undecided(void)
{
    return (int)ts_undecided;
}

void zt_ts_stats_clear(void)
{
    ts_stat_count  = 0;
    ts_stat_sum    = 0.0;
    ts_stat_max    = 0.0;
    ts_stat_stamp  = 0.0;
    ts_stat_residence = 0.0;
    ts_stat_hits   = 0;
    ts_stat_misses = 0;
}

/* kind 0 TS_MISS of a port, 1 TS_SET_FULL, 2 TS_AGED */
void zt_ts_counter(int kind, int port, long long time_fs, int *lo, int *hi)
{
    ts_age_sweep(time_fs);
    *lo = 0;
    *hi = 0;
    if (kind == 0 && port >= 0 && port < ZT_MODEL_PORTS) {
        *lo = (int)ts_miss_lo[port];
        *hi = (int)ts_miss_hi[port];
    } else if (kind == 1) {
        *lo = (int)ts_full_lo;
        *hi = (int)ts_full_hi;
    } else if (kind == 2) {
        int unsure = 0;
        for (int s = 0; s < TS_SETS; s++)
            for (int w = 0; w < TS_SLOTS; w++)
                if (ts_table[s][w].valid)
                    unsure += ts_age_state(&ts_table[s][w], time_fs) != 0 || ts_table[s][w].maybe;
        *lo = (int)ts_aged_lo;
        *hi = (int)ts_aged_lo + unsure;
    }
}

/* Valid entries now, as a range */
int zt_ts_occupancy(long long time_fs, int *lo, int *hi)
{
    int present = 0;
    ts_age_sweep(time_fs);
    int unsure  = 0;
    for (int s = 0; s < TS_SETS; s++) {
        int p, u;
        ts_set_counts(s, time_fs, &p, &u);
        present += p;
        unsure += u;
    }
    *lo = present;
    *hi = present + unsure;
    return present;
}

int zt_ts_entry(int set, int way, int *valid, int *is_dreq, int *port, int *domain, int *seq_id,
                long long *value)
{
    if (set < 0 || set >= TS_SETS || way < 0 || way >= TS_WAYS)
        return 0;
    const ts_entry_t *e = &ts_table[set][way];
    *valid   = e->valid;
    *is_dreq = e->key.is_dreq;
    *port    = e->key.port;
    *domain  = e->key.domain;
    *seq_id  = e->key.seq_id;
    *value   = (long long)e->units;
    return 1;
}
