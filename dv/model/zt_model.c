/* ============================================================================
 * zt_model.c : frame path reference model over DPI-C
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>
#include "zt_model.h"
#include "zt_model_gcl.h"

/* ----------------------------------------------------------------------------
 * Constants
 * ---------------------------------------------------------------------------- */

#define CYCLE_FS          16000000LL
#define LANE_FS           8000000LL
#define BYTE_FS           8000000LL
#define FDB_SETS          1024
#define FDB_WAYS          4
#define LEARN_DELAY_FS    (64 * CYCLE_FS)
#define LEARN_MARGIN_FS   (24 * CYCLE_FS)
#define LOOKUP_BYTE       18
#define AGE_MARGIN_CYCLES 256
#define DECISION_BYTE     64
#define CUT_MUST_BYTE     400
#define MAX_PENDING       4096
#define MSG_LEN           1024

#define REG_CTRL          0x0004
#define REG_AGE_PERIOD    0x0014
#define REG_FDB_CMD       0x0200
#define REG_FDB_MAC_LO    0x0204
#define REG_FDB_MAC_HI    0x0208
#define REG_FDB_DATA      0x020C
#define REG_FDB_INDEX     0x0210
#define REG_QCFG          0x0400
#define REG_PORT          0x1000

#define PR_CTRL           0x00
#define PR_MAX_LEN        0x04
#define PR_VLAN           0x08
#define PR_PTP_TC         0x0C
#define PR_FLOOD          0x10

#define CNT_RX_FRAME      0
#define CNT_RX_FCS        1
#define CNT_RX_RUNT       2
#define CNT_RX_JABBER     3
#define CNT_RX_PHY        4
#define CNT_RX_RESET      5
#define CNT_DROP_NO_CELL  6
#define CNT_DROP_DEST     7
#define CNT_RX_BYTES      39
#define NUM_COUNTERS      41

#define GCNT_LEARN_REFUSED 0
#define GCNT_LEARN_NEW     1
#define GCNT_AGE_REMOVED   2
#define NUM_GCOUNTERS      4

/* ----------------------------------------------------------------------------
 * State
 * ---------------------------------------------------------------------------- */

typedef struct {
    int      valid;
    int      is_static;
    uint64_t mac;
    int      vid;
    int      mask;
    int      sh;
    int64_t  refresh_fs;
} fdb_entry_t;

typedef struct {
    int64_t  end_fs;
    uint64_t mac;
    int      vid;
    int      port;
} learn_t;

typedef struct {
    uint32_t lo;
    uint32_t hi;
} range_t;

static struct {
    uint32_t          regs[0x10000 / 4];
    fdb_entry_t       fdb[FDB_SETS][FDB_WAYS];
    learn_t           pending[MAX_PENDING];
    int               num_pending;
    range_t           counter[ZT_MODEL_PORTS][NUM_COUNTERS];
    range_t           gcounter[NUM_GCOUNTERS];
    int               lossy[ZT_MODEL_PORTS];
    zt_model_frame_t **frames;
    int               num_frames;
    int               cap_frames;
    int64_t           now_fs;
    char              msg[MSG_LEN];
} model;

/* ----------------------------------------------------------------------------
 * Helpers
 * ---------------------------------------------------------------------------- */

uint32_t zt_model_crc32_c(const uint8_t *data, int len)
{
    return (uint32_t)crc32(crc32(0L, Z_NULL, 0), data, (uInt)len);
}

uint32_t zt_model_reg_value(uint32_t addr)
{
    return model.regs[(addr & 0xFFFC) >> 2];
}

static uint32_t port_reg(int port, int offset)
{
    return zt_model_reg_value(REG_PORT + 0x100 * port + offset);
}

static void count(int port, int idx, int certain)
{
    model.counter[port][idx].hi++;
    if (certain)
        model.counter[port][idx].lo++;
}

static void gcount(int idx, int certain)
{
    model.gcounter[idx].hi++;
    if (certain)
        model.gcounter[idx].lo++;
}

static int fdb_set(uint64_t mac, int vid)
{
    uint8_t key[8];
    for (int i = 0; i < 6; i++)
        key[i] = (uint8_t)(mac >> (40 - 8 * i));
    key[6] = (uint8_t)((vid >> 8) & 0x0F);
    key[7] = (uint8_t)vid;
    return (int)(zt_model_crc32_c(key, 8) & 0x3FF);
}

static uint64_t mac_at(const uint8_t *p)
{
    uint64_t mac = 0;
    for (int i = 0; i < 6; i++)
        mac = (mac << 8) | p[i];
    return mac;
}

static int64_t age_period_fs(void)
{
    return (int64_t)zt_model_reg_value(REG_AGE_PERIOD) * CYCLE_FS;
}

static int aging_on(void)
{
    return zt_model_reg_value(REG_CTRL) & 1;
}

/* ----------------------------------------------------------------------------
 * Reset
 * ---------------------------------------------------------------------------- */

static void reset_regs(void)
{
    memset(model.regs, 0, sizeof(model.regs));
    model.regs[0x0000 / 4] = 0x5A540001;
    model.regs[REG_AGE_PERIOD / 4] = 0x3B9ACA00;
    model.regs[0x0128 / 4] = 16;
    model.regs[0x0134 / 4] = 0x000F4240;
    for (int q = 0; q <= 64; q++)
        model.regs[(REG_QCFG + 4 * q) / 4] = 2047u << 16;
    for (int p = 0; p < ZT_MODEL_PORTS; p++) {
        uint32_t base = (REG_PORT + 0x100 * p) / 4;
        model.regs[base + PR_CTRL / 4] = 0x7;
        model.regs[base + PR_MAX_LEN / 4] = 2000;
        model.regs[base + PR_VLAN / 4] = 0x1;
        model.regs[base + PR_PTP_TC / 4] = 7;
        model.regs[base + PR_FLOOD / 4] = 0x0FF;
    }
}

void zt_model_reset(long long time_fs)
{
    for (int i = 0; i < model.num_frames; i++) {
        if (model.frames[i]) {
            free(model.frames[i]->data);
            free(model.frames[i]);
        }
    }
    free(model.frames);
    memset(&model, 0, sizeof(model));
    reset_regs();
    model.now_fs = time_fs;
    zt_model_ptp_reset(time_fs);
    zt_gcl_model_reset();
    zt_model_psf_reset();
}

void zt_model_set_lossy(int port, int class_mask)
{
    if (port >= 0 && port < ZT_MODEL_PORTS)
        model.lossy[port] = class_mask;
}

/* ----------------------------------------------------------------------------
 * Forwarding table
 * ---------------------------------------------------------------------------- */

/* Aging state of a learned entry at a time: 0 present, 1 either, 2 removed */
static int age_state(const fdb_entry_t *e, int64_t t)
{
    if (!e->valid || e->is_static || !aging_on())
        return 0;
    int64_t period = age_period_fs();
    int64_t since = t - e->refresh_fs;
    if (since < 2 * period - AGE_MARGIN_CYCLES * CYCLE_FS)
        return 0;
    if (since > 3 * period + AGE_MARGIN_CYCLES * CYCLE_FS)
        return 2;
    return 1;
}

static void age_sweep(int64_t t)
{
    if (!aging_on())
        return;
    for (int s = 0; s < FDB_SETS; s++) {
        for (int w = 0; w < FDB_WAYS; w++) {
            fdb_entry_t *e = &model.fdb[s][w];
            if (e->valid && !e->is_static && age_state(e, t) == 2) {
                e->valid = 0;
                gcount(GCNT_AGE_REMOVED, 1);
            }
        }
    }
}

static fdb_entry_t *fdb_find(uint64_t mac, int vid)
{
    int s = fdb_set(mac, vid);
    for (int w = 0; w < FDB_WAYS; w++) {
        fdb_entry_t *e = &model.fdb[s][w];
        if (e->valid && e->mac == mac && e->vid == vid)
            return e;
    }
    return NULL;
}

static fdb_entry_t *fdb_free_way(uint64_t mac, int vid)
{
    int s = fdb_set(mac, vid);
    for (int w = 0; w < FDB_WAYS; w++)
        if (!model.fdb[s][w].valid)
            return &model.fdb[s][w];
    return NULL;
}

/* A set with an entry in its aging window makes a refusal uncertain */
static int set_has_aging(uint64_t mac, int vid, int64_t t)
{
    int s = fdb_set(mac, vid);
    for (int w = 0; w < FDB_WAYS; w++)
        if (age_state(&model.fdb[s][w], t) == 1)
            return 1;
    return 0;
}

static void learn_apply(const learn_t *l)
{
    fdb_entry_t *e = fdb_find(l->mac, l->vid);
    if (e) {
        if (e->is_static)
            return;
        e->mask = 1 << l->port;
        e->refresh_fs = l->end_fs;
        return;
    }
    e = fdb_free_way(l->mac, l->vid);
    if (!e) {
        int uncertain = set_has_aging(l->mac, l->vid, l->end_fs);
        gcount(GCNT_LEARN_REFUSED, !uncertain);
        if (uncertain)
            model.gcounter[GCNT_LEARN_NEW].hi++;
        return;
    }
    e->valid = 1;
    e->is_static = 0;
    e->mac = l->mac;
    e->vid = l->vid;
    e->mask = 1 << l->port;
    e->sh = 0;
    e->refresh_fs = l->end_fs;
    gcount(GCNT_LEARN_NEW, 1);
}

/* Commit every learn that has certainly taken effect by time t */
static void learn_commit(int64_t t)
{
    int kept = 0;
    for (int i = 0; i < model.num_pending; i++) {
        learn_t *l = &model.pending[i];
        if (l->end_fs + LEARN_DELAY_FS + LEARN_MARGIN_FS <= t)
            learn_apply(l);
        else
            model.pending[kept++] = *l;
    }
    model.num_pending = kept;
}

static void learn_queue(uint64_t mac, int vid, int port, int64_t end_fs)
{
    if (model.num_pending == MAX_PENDING)
        learn_commit(model.pending[0].end_fs + LEARN_DELAY_FS + LEARN_MARGIN_FS);
    learn_t *l = &model.pending[model.num_pending++];
    l->end_fs = end_fs;
    l->mac = mac;
    l->vid = vid;
    l->port = port;
}

/* Destination of a lookup as (must, may), with learn and aging windows */
static void fdb_lookup(uint64_t da, int vid, int flood, int64_t t, int *must, int *may, int *hit_static)
{
    int results[4];
    int n = 0;
    *hit_static = 0;

    fdb_entry_t *e = fdb_find(da, vid);
    int base = flood;
    int aged = 0;
    if (e) {
        int st = age_state(e, t);
        if (st == 2)
            base = flood;
        else
            base = e->mask;
        if (st == 1)
            aged = 1;
        *hit_static = e->is_static;
    }
    results[n++] = base;
    if (aged)
        results[n++] = flood;

    /* learns of this key still in flight */
    if (!e || !e->is_static) {
        for (int i = 0; i < model.num_pending && n < 4; i++) {
            learn_t *l = &model.pending[i];
            if (l->mac != da || l->vid != vid)
                continue;
            if (l->end_fs - LEARN_MARGIN_FS > t)
                continue;
            results[n++] = 1 << l->port;
        }
    }

    int and_mask = 0x1FF;
    int or_mask = 0;
    for (int i = 0; i < n; i++) {
        and_mask &= results[i];
        or_mask |= results[i];
    }
    *must = and_mask;
    *may = or_mask & ~and_mask;
}

static void fdb_command(uint32_t op, int64_t t)
{
    uint32_t mac_lo = zt_model_reg_value(REG_FDB_MAC_LO);
    uint32_t mac_hi = zt_model_reg_value(REG_FDB_MAC_HI);
    uint32_t data = zt_model_reg_value(REG_FDB_DATA);
    uint64_t mac = ((uint64_t)(mac_hi & 0xFFFF) << 32) | mac_lo;
    int vid = (mac_hi >> 16) & 0xFFF;
    uint32_t status = op & 7;
    fdb_entry_t *e;

    learn_commit(t);
    age_sweep(t);

    switch (op & 7) {
    case 1:
        e = fdb_find(mac, vid);
        if (!e)
            e = fdb_free_way(mac, vid);
        if (!e) {
            status |= 1u << 31;
            break;
        }
        e->valid = 1;
        e->is_static = 1;
        e->mac = mac;
        e->vid = vid;
        e->mask = data & 0x1FF;
        e->sh = (data >> 18) & 1 ? (int)((data >> 24) & 0xFF) : -1;
        e->refresh_fs = t;
        break;
    case 2:
        e = fdb_find(mac, vid);
        if (e)
            status |= 1u << 30;
        break;
    case 3:
        e = fdb_find(mac, vid);
        if (e)
            e->valid = 0;
        else
            status |= 1u << 31;
        break;
    default:
        break;
    }
    model.regs[REG_FDB_CMD / 4] = status;
}

void zt_model_fdb_expect(int mac_hi, int mac_lo, int vid, long long time_fs, int *state, int *mask)
{
    uint64_t mac = ((uint64_t)((uint32_t)mac_hi & 0xFFFF) << 32) | (uint32_t)mac_lo;
    learn_commit(time_fs);
    age_sweep(time_fs);
    fdb_entry_t *e = fdb_find(mac, vid & 0xFFF);
    *mask = e ? e->mask : 0;
    *state = e ? 1 : 0;
    if (e && age_state(e, time_fs) == 1)
        *state = 2;
    for (int i = 0; i < model.num_pending; i++)
        if (model.pending[i].mac == mac && model.pending[i].vid == (vid & 0xFFF))
            *state = 2;
}

/* ----------------------------------------------------------------------------
 * Registers
 * ---------------------------------------------------------------------------- */

static int reg_listed(uint32_t a)
{
    if (a <= 0x0014 || (a >= 0x0020 && a <= 0x0028))
        return 1;
    if (a >= 0x0100 && a <= 0x014C)
        return 1;
    if (a >= 0x0180 && a <= 0x0190)
        return 1;
    if (a >= 0x0200 && a <= 0x0210)
        return 1;
    if (a >= 0x0300 && a <= 0x030C)
        return 1;
    if (a >= REG_QCFG && a <= REG_QCFG + 4 * 64)
        return 1;
    if (a >= REG_PORT && a < REG_PORT + 0x900) {
        uint32_t o = a & 0xFF;
        return o <= 0x1C || (o >= 0x40 && o <= 0x7C);
    }
    return 0;
}

void zt_model_apb_write(int addr, int data, int strb, long long time_fs)
{
    uint32_t a = (uint32_t)addr & 0xFFFC;
    uint32_t old = model.regs[a / 4];
    uint32_t merged = old;
    for (int b = 0; b < 4; b++)
        if (strb & (1 << b))
            merged = (merged & ~(0xFFu << (8 * b))) | ((uint32_t)data & (0xFFu << (8 * b)));

    model.now_fs = time_fs;
    learn_commit(time_fs);
    age_sweep(time_fs);

    if (reg_listed(a)) {
        int read_only = (a <= 0x0000) || a == 0x0008 || (a >= 0x0100 && a <= 0x0114) ||
                        (a >= 0x0138 && a <= 0x014C) || (a >= 0x0180 && a <= 0x0190) ||
                        (a >= 0x0300 && a <= 0x030C) ||
                        (a >= REG_PORT && (a & 0xFF) >= 0x40);
        if (a == REG_FDB_CMD) {
            model.regs[a / 4] = merged;
            fdb_command(merged, time_fs);
        } else if (a == 0x000C) {
            /* W1C status, not mirrored */
        } else if (!read_only) {
            model.regs[a / 4] = merged;
        }
    }
    zt_model_ptp_reg_write(a, (uint32_t)data, (uint32_t)strb, time_fs);
}

int zt_model_reg_listed(int addr)
{
    return reg_listed((uint32_t)addr & 0xFFFC);
}

/* Expected read value of a configuration register: 1 when it is mirrored */
int zt_model_reg_expect(int addr, int *value, int *mask)
{
    uint32_t a = (uint32_t)addr & 0xFFFC;
    *value = (int)model.regs[a / 4];
    *mask = 0;
    if (a == 0x0000) { *mask = -1; return 1; }
    if (a == REG_CTRL) { *mask = 0x1; return 1; }
    if (a == REG_AGE_PERIOD) { *mask = -1; return 1; }
    if (a >= REG_QCFG && a <= REG_QCFG + 4 * 64) { *mask = 0x0FFF0FFF; return 1; }
    if (a >= REG_PORT && a < REG_PORT + 0x900) {
        switch (a & 0xFF) {
        case PR_CTRL:    *mask = 0x7; return 1;
        case PR_MAX_LEN: *mask = 0x7FF; return 1;
        case PR_VLAN:    *mask = 0x70FFF; return 1;
        case PR_PTP_TC:  *mask = 0x7; return 1;
        case PR_FLOOD:   *mask = 0x1FF; return 1;
        default:         return 0;
        }
    }
    if (a == REG_FDB_CMD) { *mask = (int)0xC0000007; return 1; }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Classification
 * ---------------------------------------------------------------------------- */

static void classify(zt_model_frame_t *f, int *vid)
{
    const uint8_t *d = f->data;
    int port = f->in_port;
    uint32_t vlan_reg = port_reg(port, PR_VLAN);
    int off = 12;

    *vid = vlan_reg & 0xFFF;
    f->tc = (vlan_reg >> 16) & 7;
    f->vlan = 0;
    if (f->len >= 18 && d[12] == 0x81 && d[13] == 0x00) {
        f->vlan = 1;
        *vid = ((d[14] << 8) | d[15]) & 0xFFF;
        f->tc = d[14] >> 5;
        /* priority-tagged: looked up and learned as untagged */
        if (*vid == 0)
            *vid = vlan_reg & 0xFFF;
        off = 16;
    }

    /* PTP version 2 in a supported encapsulation */
    int ptp = -1;
    if (f->len >= off + 2) {
        int type = (d[off] << 8) | d[off + 1];
        int ip = off + 2;
        if (type == 0x88F7) {
            ptp = ip;
        } else if (type == 0x0800 && f->len >= ip + 28) {
            int udp = ip + 20;
            int dport = (d[udp + 2] << 8) | d[udp + 3];
            if (d[ip] == 0x45 && d[ip + 9] == 17 && (dport == 319 || dport == 320))
                ptp = udp + 8;
        } else if (type == 0x86DD && f->len >= ip + 48) {
            int udp = ip + 40;
            int dport = (d[udp + 2] << 8) | d[udp + 3];
            if (d[ip + 6] == 17 && (dport == 319 || dport == 320))
                ptp = udp + 8;
        }
    }
    f->is_ptp = 0;
    if (ptp >= 0 && f->len >= ptp + 34 && (d[ptp + 1] & 0x0F) == 2) {
        f->is_ptp = 1;
        f->ptp_offset = ptp;
        f->ptp_msg = d[ptp] & 0x0F;
        f->tc = port_reg(port, PR_PTP_TC) & 7;
    }
}

/* ----------------------------------------------------------------------------
 * Frame store
 * ---------------------------------------------------------------------------- */

static zt_model_frame_t *frame_new(int port, const uint8_t *data, int len)
{
    zt_model_frame_t *f = (zt_model_frame_t *)calloc(1, sizeof(*f));
    f->in_port = port;
    f->len = len;
    /* Runts down to one byte are classified like other frames, so the header
     * fields past their end read as zero. */
    f->data = (uint8_t *)calloc(len > 128 ? len : 128, 1);
    memcpy(f->data, data, len);
    if (model.num_frames == model.cap_frames) {
        model.cap_frames = model.cap_frames ? 2 * model.cap_frames : 4096;
        model.frames = (zt_model_frame_t **)realloc(model.frames, model.cap_frames * sizeof(*model.frames));
    }
    f->id = model.num_frames;
    model.frames[model.num_frames++] = f;
    return f;
}

static zt_model_frame_t *frame_get(int id)
{
    if (id < 0 || id >= model.num_frames)
        return NULL;
    return model.frames[id];
}

/* ----------------------------------------------------------------------------
 * Destinations and admission
 * ---------------------------------------------------------------------------- */

static void admit(zt_model_frame_t *f, int *must, int *may)
{
    int max_len = port_reg(f->in_port, PR_MAX_LEN) & 0x7FF;
    int cells = (max_len + 63) / 64;
    for (int p = 0; p < ZT_MODEL_PORTS; p++) {
        int bit = 1 << p;
        if (!((*must | *may) & bit))
            continue;
        int q = (p == ZT_MODEL_HOST) ? 64 : 8 * p + f->tc;
        uint32_t qcfg = zt_model_reg_value(REG_QCFG + 4 * q);
        int limit = (qcfg >> 16) & 0xFFF;
        if (limit < cells) {
            *must &= ~bit;
            *may &= ~bit;
            count(p, CNT_DROP_NO_CELL, 1);
            continue;
        }
        int cls = (p == ZT_MODEL_HOST) ? 1 : (1 << f->tc);
        if ((model.lossy[p] & cls) && (*must & bit)) {
            *must &= ~bit;
            *may |= bit;
        }
    }
}

static void decide(zt_model_frame_t *f, int vid, int hints)
{
    int port = f->in_port;
    int must = 0, may = 0, hit_static = 0;
    int sh = -1;

    for (int p = 0; p < ZT_MODEL_PORTS; p++)
        f->reason[p] = 0;

    if (port == ZT_MODEL_HOST && !((f->host_user >> 20) & 1)) {
        must = (f->host_user >> 12) & 0xFF;
        f->tc = (f->host_user >> 9) & 7;
    } else {
        uint64_t da = mac_at(f->data);
        int flood = port_reg(port, PR_FLOOD) & 0x1FF;
        int group = (f->data[0] & 1) != 0;
        int64_t lookup_fs = f->sfd_fs + LOOKUP_BYTE * BYTE_FS;
        fdb_lookup(da, vid, flood, lookup_fs, &must, &may, &hit_static);
        if (group && !hit_static) {
            must = flood;
            may = 0;
        }
        if ((must | may) & (1 << ZT_MODEL_HOST)) {
            fdb_entry_t *e = fdb_find(da, vid);
            int hit = e && age_state(e, lookup_fs) != 2 && (!group || e->is_static);
            f->reason[ZT_MODEL_HOST] = hit ? 2 : 1;
        }
        fdb_entry_t *s_entry = fdb_find(da, vid);
        if (s_entry && s_entry->is_static)
            sh = s_entry->sh;
    }

    must &= ~(1 << port);
    may &= ~(1 << port);
    for (int p = 0; p < ZT_MODEL_PORTS; p++) {
        if (!(port_reg(p, PR_CTRL) & 2)) {
            must &= ~(1 << p);
            may &= ~(1 << p);
        }
    }
    if (!(port_reg(port, PR_CTRL) & 1)) {
        must = 0;
        may = 0;
    }

    /* A runt ends before its decision, which may be made or skipped */
    if (!must && !may && (port_reg(port, PR_CTRL) & 1))
        count(port, CNT_DROP_DEST, f->err_kind != ZT_ERR_RUNT);
    else if (!must && may)
        model.counter[port][CNT_DROP_DEST].hi++;

    f->must = must;
    f->may = may;
    zt_model_ptp_ingress(f);
    must = f->must;
    may = f->may;
    zt_model_psf_decide(f, sh, &must, &may, hints);
    admit(f, &must, &may);

    /* receive errors */
    if (f->err_kind != ZT_ERR_NONE) {
        f->bad_fcs = 1;
        if (f->err_kind == ZT_ERR_RUNT || f->err_pos < DECISION_BYTE) {
            must = 0;
            may = 0;
        } else {
            int idle_cut = (hints & ZT_HINT_IDLE_EGRESS) && f->err_pos >= CUT_MUST_BYTE;
            int all = must | may;
            must = idle_cut ? (all & 0xFF) : 0;
            may = all & ~must;
        }
        if (f->err_kind == ZT_ERR_FCS)
            may &= ~(1 << ZT_MODEL_HOST);
    }

    if (hints & ZT_HINT_NO_DELIVERY) {
        must = 0;
        may = 0;
    } else if (hints & ZT_HINT_CORE_WINDOW) {
        may |= must;
        must = 0;
    }

    f->must = must;
    f->may = may;
}

/* ----------------------------------------------------------------------------
 * Ingress
 * ---------------------------------------------------------------------------- */

int zt_model_ingress(int port, const unsigned char *data, int len, long long sfd_fs,
                     long long end_fs, int err_kind, int err_pos, int hints)
{
    if (len > ZT_MODEL_MAX_BYTES)
        len = ZT_MODEL_MAX_BYTES;
    const uint8_t *bytes = data;
    zt_model_frame_t *f = frame_new(port, bytes, len);
    int vid = 0;

    f->sfd_fs = sfd_fs;
    f->end_fs = end_fs;
    model.now_fs = sfd_fs;
    learn_commit(sfd_fs + LOOKUP_BYTE * BYTE_FS);
    age_sweep(sfd_fs);

    /* error class, first known error wins */
    int max_len = port_reg(port, PR_MAX_LEN) & 0x7FF;
    int certain_counts = !(hints & (ZT_HINT_NO_DELIVERY | ZT_HINT_CORE_WINDOW));
    f->err_kind = ZT_ERR_NONE;
    f->err_pos = len;
    if (err_kind == ZT_ERR_RESET || err_kind == ZT_ERR_PHY) {
        f->err_kind = err_kind;
        f->err_pos = err_pos;
    }
    if (len > max_len && (f->err_kind == ZT_ERR_NONE || f->err_pos > max_len)) {
        f->err_kind = ZT_ERR_JABBER;
        f->err_pos = max_len;
    }
    if (f->err_kind == ZT_ERR_NONE && len < 64) {
        f->err_kind = ZT_ERR_RUNT;
        f->err_pos = len;
    }
    if (f->err_kind == ZT_ERR_NONE &&
        zt_model_crc32_c(bytes, len - 4) != (uint32_t)(bytes[len - 4] | (bytes[len - 3] << 8) |
                                                       (bytes[len - 2] << 16) | ((uint32_t)bytes[len - 1] << 24))) {
        f->err_kind = ZT_ERR_FCS;
        f->err_pos = len;
    }

    if (port_reg(port, PR_CTRL) & 1) {
        int idx = CNT_RX_FRAME;
        switch (f->err_kind) {
        case ZT_ERR_FCS:    idx = CNT_RX_FCS; break;
        case ZT_ERR_RUNT:   idx = CNT_RX_RUNT; break;
        case ZT_ERR_JABBER: idx = CNT_RX_JABBER; break;
        case ZT_ERR_PHY:    idx = CNT_RX_PHY; break;
        case ZT_ERR_RESET:  idx = CNT_RX_RESET; break;
        default:            break;
        }
        if (!(hints & ZT_HINT_NO_DELIVERY) || (hints & ZT_HINT_CORE_WINDOW)) {
            count(port, idx, certain_counts);
            if (idx == CNT_RX_FRAME) {
                model.counter[port][CNT_RX_BYTES].hi += (uint32_t)len;
                if (certain_counts)
                    model.counter[port][CNT_RX_BYTES].lo += (uint32_t)len;
            }
        }
    }

    /* learning follows the MAC's error, not a stream filter's maximum SDU */
    int mac_err = f->err_kind;
    classify(f, &vid);
    decide(f, vid, hints);

    /* learning */
    if (mac_err == ZT_ERR_NONE && (port_reg(port, PR_CTRL) & 4) && (port_reg(port, PR_CTRL) & 1) &&
        !(f->data[6] & 1) && !(hints & ZT_HINT_NO_DELIVERY))
        learn_queue(mac_at(f->data + 6), vid, port, end_fs);

    return f->id;
}

int zt_model_host_ingress(const unsigned char *data, int len, int tuser, long long time_fs)
{
    uint8_t frame[ZT_MODEL_MAX_BYTES];
    if (len > ZT_MODEL_MAX_BYTES - 64)
        len = ZT_MODEL_MAX_BYTES - 64;
    const uint8_t *bytes = data;
    int n = len;
    int vid = 0;

    memcpy(frame, bytes, len);
    while (n < 60)
        frame[n++] = 0;
    uint32_t fcs = zt_model_crc32_c(frame, n);
    for (int i = 0; i < 4; i++)
        frame[n++] = (uint8_t)(fcs >> (8 * i));

    zt_model_frame_t *f = frame_new(ZT_MODEL_HOST, frame, n);
    f->host_user = (uint32_t)tuser;
    f->sfd_fs = time_fs;
    f->end_fs = time_fs;
    f->err_kind = ZT_ERR_NONE;
    f->err_pos = n;
    model.now_fs = time_fs;
    learn_commit(time_fs);
    age_sweep(time_fs);
    classify(f, &vid);
    decide(f, vid, 0);
    return f->id;
}

void zt_model_dest(int id, int *must, int *may, int *tc, int *flags)
{
    zt_model_frame_t *f = frame_get(id);
    *must = f ? f->must : 0;
    *may = f ? f->may : 0;
    *tc = f ? f->tc : 0;
    *flags = f ? (f->bad_fcs | (f->err_kind << 4)) : 0;
}

void zt_model_info(int id, int *in_port, long long *decision_fs)
{
    zt_model_frame_t *f = frame_get(id);
    *in_port = f ? f->in_port : -1;
    *decision_fs = 0;
    if (!f)
        return;
    if (f->in_port == ZT_MODEL_HOST)
        *decision_fs = f->sfd_fs + (int64_t)((f->len + 3) / 4) * CYCLE_FS;
    else
        *decision_fs = f->sfd_fs + (int64_t)(f->len < DECISION_BYTE ? f->len : DECISION_BYTE) * BYTE_FS;
}

/* ----------------------------------------------------------------------------
 * Egress check
 * ---------------------------------------------------------------------------- */

const char *zt_model_message(void)
{
    return model.msg;
}

static int fcs_good(const uint8_t *obs, int len)
{
    if (len < 5)
        return 0;
    uint32_t fcs = zt_model_crc32_c(obs, len - 4);
    uint32_t seen = obs[len - 4] | (obs[len - 3] << 8) | (obs[len - 2] << 16) | ((uint32_t)obs[len - 1] << 24);
    return fcs == seen;
}

int zt_model_check(int id, int port, const unsigned char *obs, int len, long long sfd_fs,
                   int tx_er, int host_info)
{
    zt_model_frame_t *f = frame_get(id);
    model.msg[0] = 0;
    if (!f)
        return ZT_CHECK_OTHER;
    if (len > ZT_MODEL_MAX_BYTES)
        len = ZT_MODEL_MAX_BYTES;

    int r = zt_model_ptp_check(f, port, obs, len, sfd_fs, tx_er, model.msg, MSG_LEN);
    if (r != ZT_CHECK_UNHANDLED)
        return r;
    r = zt_model_gcl_check(f, port, obs, len, tx_er, model.msg, MSG_LEN);
    if (r != ZT_CHECK_UNHANDLED)
        return r;

    /* identity from the first 14 bytes and the next 16 */
    int ident = len >= 30 && f->len >= 30 && memcmp(obs, f->data, 30) == 0;
    if (!ident)
        return ZT_CHECK_OTHER;

    if (f->bad_fcs) {
        if (len < 8 || len > f->len || memcmp(obs, f->data, len - 4) != 0) {
            snprintf(model.msg, MSG_LEN, "frame %d errored copy: %d bytes sent of %d, not a prefix of the input", id,
                     len, f->len);
            return ZT_CHECK_MISMATCH;
        }
        if (fcs_good(obs, len)) {
            snprintf(model.msg, MSG_LEN, "frame %d with receive error (kind %d at byte %d) sent with a good FCS", id,
                     f->err_kind, f->err_pos);
            return ZT_CHECK_MISMATCH;
        }
        if (f->err_kind == ZT_ERR_FCS && len != f->len) {
            snprintf(model.msg, MSG_LEN, "frame %d with bad FCS sent with %d bytes, received %d", id, len, f->len);
            return ZT_CHECK_MISMATCH;
        }
        if (f->err_kind == ZT_ERR_JABBER && len > (int)(port_reg(f->in_port, PR_MAX_LEN) & 0x7FF)) {
            snprintf(model.msg, MSG_LEN, "jabber frame %d sent with %d bytes, past MAX_LEN", id, len);
            return ZT_CHECK_MISMATCH;
        }
        return ZT_CHECK_PASS;
    }

    if (len != f->len || memcmp(obs, f->data, len) != 0) {
        int first = -1;
        int n = len < f->len ? len : f->len;
        for (int i = 0; i < n; i++)
            if (obs[i] != f->data[i]) {
                first = i;
                break;
            }
        if (first < 0)
            first = n;
        snprintf(model.msg, MSG_LEN,
                 "frame %d from port %d to port %d: %d bytes seen, %d expected, first difference at byte %d", id,
                 f->in_port, port, len, f->len, first);
        return ZT_CHECK_MISMATCH;
    }
    if (tx_er) {
        snprintf(model.msg, MSG_LEN, "frame %d to port %d sent with tx_er", id, port);
        return ZT_CHECK_MISMATCH;
    }
    if (port == ZT_MODEL_HOST) {
        int in_port = (host_info >> 4) & 0xF;
        int reason = host_info & 0xF;
        if (in_port != f->in_port || reason != f->reason[ZT_MODEL_HOST]) {
            snprintf(model.msg, MSG_LEN, "frame %d to host: IN_PORT %d REASON %d, expected %d and %d", id, in_port,
                     reason, f->in_port, f->reason[ZT_MODEL_HOST]);
            return ZT_CHECK_MISMATCH;
        }
    }
    return ZT_CHECK_PASS;
}

/* ----------------------------------------------------------------------------
 * Counters and utilities
 * ---------------------------------------------------------------------------- */

void zt_model_counter(int port, int idx, int *lo, int *hi)
{
    range_t r = {0, 0xFFFFFFFFu};
    if (port < 0 && idx >= 0 && idx < NUM_GCOUNTERS)
        r = model.gcounter[idx];
    else if (port >= 0 && port < ZT_MODEL_PORTS && idx >= 0 && idx < NUM_COUNTERS)
        r = model.counter[port][idx];
    *lo = (int)r.lo;
    *hi = (int)r.hi;
}

void zt_model_sync(long long time_fs)
{
    model.now_fs = time_fs;
    learn_commit(time_fs);
    age_sweep(time_fs);
}

int zt_model_crc32(const unsigned char *data, int len)
{
    if (len > ZT_MODEL_MAX_BYTES)
        len = ZT_MODEL_MAX_BYTES;
    return (int)zt_model_crc32_c(data, len);
}

int zt_model_fdb_set(int mac_hi, int mac_lo, int vid)
{
    uint64_t mac = ((uint64_t)((uint32_t)mac_hi & 0xFFFF) << 32) | (uint32_t)mac_lo;
    return fdb_set(mac, vid & 0xFFF);
}
