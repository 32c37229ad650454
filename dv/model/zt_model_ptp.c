/* ============================================================================
 * zt_model_ptp.c : transparent clock reference model
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>

#include "zt_model.h"
#include "zt_model_ptp.h"
#include "zt_model_ts.h"

/* ----------------------------------------------------------------------------
 * Byte helpers
 * ---------------------------------------------------------------------------- */

static unsigned ptp_get16(const uint8_t *p)
{
    return ((unsigned)p[0] << 8) | p[1];
}

static void ptp_put16(uint8_t *p, unsigned value)
{
    p[0] = (uint8_t)(value >> 8);
    p[1] = (uint8_t)value;
}

static int64_t ptp_get64(const uint8_t *p)
{
    uint64_t value = 0;
    for (int i = 0; i < 8; i++)
        value = (value << 8) | p[i];
    return (int64_t)value;
}

static void ptp_put64(uint8_t *p, int64_t value)
{
    uint64_t bits = (uint64_t)value;
    for (int i = 7; i >= 0; i--) {
        p[i] = (uint8_t)bits;
        bits >>= 8;
    }
}

uint32_t zt_ptp_crc32_c(const uint8_t *data, int len)
{
    return (uint32_t)crc32(crc32(0L, Z_NULL, 0), data, (uInt)len);
}

static void ptp_write_fcs(uint8_t *frame, int len, int bad)
{
    uint32_t fcs = zt_ptp_crc32_c(frame, len - 4);
    if (bad)
        fcs = ~fcs;
    for (int i = 0; i < 4; i++)
        frame[len - 4 + i] = (uint8_t)(fcs >> (8 * i));
}

static int ptp_fcs_state(const uint8_t *frame, int len)
{
    uint32_t fcs = zt_ptp_crc32_c(frame, len - 4);
    uint32_t seen = 0;
    for (int i = 0; i < 4; i++)
        seen |= (uint32_t)frame[len - 4 + i] << (8 * i);
    if (seen == fcs)
        return 1;
    if (seen == ~fcs)
        return 2;
    return 0;
}

/* ----------------------------------------------------------------------------
 * Parse
 * ---------------------------------------------------------------------------- */

int zt_ptp_parse_c(const uint8_t *frame, int len, zt_ptp_info_t *info)
{
    memset(info, 0, sizeof(*info));
    info->ptp_offset = -1;
    info->udp_offset = -1;
    info->ip_offset  = -1;
    info->msg_type   = -1;

    int body = len - 4;
    if (body < 14)
        return 0;

    int offset    = 12;
    unsigned type = ptp_get16(frame + offset);
    if (type == 0x8100) {
        info->vlan = 1;
        offset     = 16;
        if (body < 18)
            return 0;
        type = ptp_get16(frame + offset);
    }
    offset += 2;

    if (type == 0x88F7) {
        info->encap      = ZT_PTP_ENCAP_L2;
        info->ptp_offset = offset;
    } else if (type == 0x0800) {
        if (body < offset + 28)
            return 0;
        if (frame[offset] != 0x45 || frame[offset + 9] != 17)
            return 0;
        info->ip_offset  = offset;
        info->udp_offset = offset + 20;
    } else if (type == 0x86DD) {
        if (body < offset + 48)
            return 0;
        if ((frame[offset] >> 4) != 6 || frame[offset + 6] != 17)
            return 0;
        info->ip_offset  = offset;
        info->udp_offset = offset + 40;
    } else {
        return 0;
    }

    if (info->udp_offset >= 0) {
        unsigned port = ptp_get16(frame + info->udp_offset + 2);
        if (port != 319 && port != 320)
            return 0;
        info->encap      = (type == 0x0800) ? ZT_PTP_ENCAP_IPV4 : ZT_PTP_ENCAP_IPV6;
        info->ptp_offset = info->udp_offset + 8;
    }

    const uint8_t *ptp = frame + info->ptp_offset;
    if (body < info->ptp_offset + 34) {
        info->encap = ZT_PTP_ENCAP_NONE;
        return 0;
    }
    info->msg_type    = ptp[0] & 0x0F;
    info->version_ok  = (ptp[1] & 0x0F) == 2;
    info->msg_length  = (int)ptp_get16(ptp + 2);
    info->two_step    = (ptp[6] >> 1) & 1;
    info->correction  = ptp_get64(ptp + 8);
    info->sequence_id = (uint16_t)ptp_get16(ptp + 30);

    if (info->encap == ZT_PTP_ENCAP_IPV6) {
        int udp_length  = (int)ptp_get16(frame + info->udp_offset + 4);
        info->comp_room = udp_length >= 8 + info->msg_length + 2 &&
                          info->ptp_offset + info->msg_length + 2 <= body;
    }

    if (!info->version_ok) {
        info->encap = ZT_PTP_ENCAP_NONE;
        return 0;
    }
    return 1;
}

/* ----------------------------------------------------------------------------
 * Action per message type and mode
 * ---------------------------------------------------------------------------- */

int zt_ptp_action_c(const zt_ptp_info_t *info, int mode)
{
    int p2p      = (mode & ZT_PTP_MODE_P2P) != 0;
    int two_step = (mode & ZT_PTP_MODE_TWO_STEP) != 0;

    if (info->encap == ZT_PTP_ENCAP_NONE)
        return ZT_PTP_ACT_FORWARD;

    int roomless = info->encap == ZT_PTP_ENCAP_IPV6 && !info->comp_room;

    switch (info->msg_type) {
    case ZT_PTP_SYNC:
        if (two_step && info->two_step)
            return ZT_PTP_ACT_TWO_STEP;
        return roomless ? ZT_PTP_ACT_UNCORR : ZT_PTP_ACT_CORRECT;
    case ZT_PTP_DELAY_REQ:
        if (p2p)
            return ZT_PTP_ACT_DISCARD;
        if (two_step)
            return ZT_PTP_ACT_TWO_STEP;
        return roomless ? ZT_PTP_ACT_UNCORR : ZT_PTP_ACT_CORRECT;
    case ZT_PTP_PDELAY_REQ:
    case ZT_PTP_PDELAY_RESP:
        if (p2p)
            return ZT_PTP_ACT_TERMINATE;
        return roomless ? ZT_PTP_ACT_UNCORR : ZT_PTP_ACT_CORRECT;
    case ZT_PTP_DELAY_RESP:
        return p2p ? ZT_PTP_ACT_DISCARD : ZT_PTP_ACT_GENERAL;
    case ZT_PTP_PDELAY_RESP_FU:
        return p2p ? ZT_PTP_ACT_TERMINATE : ZT_PTP_ACT_GENERAL;
    default:
        return ZT_PTP_ACT_GENERAL;
    }
}

/* ----------------------------------------------------------------------------
 * UDP checksum
 * ---------------------------------------------------------------------------- */

static uint32_t ptp_sum_words(const uint8_t *data, int len, uint32_t sum)
{
    for (int i = 0; i + 1 < len; i += 2)
        sum += ptp_get16(data + i);
    if (len & 1)
        sum += (uint32_t)data[len - 1] << 8;
    return sum;
}

static uint16_t ptp_fold(uint32_t sum)
{
    while (sum >> 16)
        sum = (sum & 0xFFFF) + (sum >> 16);
    return (uint16_t)sum;
}

/* Ones' complement sum over pseudo-header, UDP header and payload */
uint16_t zt_ptp_udp_sum_c(const uint8_t *frame, int len, const zt_ptp_info_t *info)
{
    const uint8_t *ip  = frame + info->ip_offset;
    const uint8_t *udp = frame + info->udp_offset;
    int udp_length     = (int)ptp_get16(udp + 4);
    int body           = len - 4;
    uint32_t sum       = 0;

    if (info->udp_offset + udp_length > body)
        udp_length = body - info->udp_offset;

    if (info->encap == ZT_PTP_ENCAP_IPV4) {
        sum = ptp_sum_words(ip + 12, 8, sum);
        sum += 17;
        sum += ptp_get16(udp + 4);
    } else {
        sum = ptp_sum_words(ip + 8, 32, sum);
        sum += ptp_get16(udp + 4);
        sum += 17;
    }
    sum = ptp_sum_words(udp, udp_length, sum);
    return ptp_fold(sum);
}

/* 1 valid, 0 invalid, 2 zero (IPv4 only) */
int zt_ptp_udp_valid_c(const uint8_t *frame, int len, const zt_ptp_info_t *info)
{
    if (info->encap != ZT_PTP_ENCAP_IPV4 && info->encap != ZT_PTP_ENCAP_IPV6)
        return 1;
    if (info->encap == ZT_PTP_ENCAP_IPV4 && ptp_get16(frame + info->udp_offset + 6) == 0)
        return 2;
    return zt_ptp_udp_sum_c(frame, len, info) == 0xFFFF;
}

static void ptp_udp_checksum_fill(uint8_t *frame, int len, const zt_ptp_info_t *info)
{
    ptp_put16(frame + info->udp_offset + 6, 0);
    uint16_t sum = (uint16_t)~zt_ptp_udp_sum_c(frame, len, info);
    if (sum == 0)
        sum = 0xFFFF;
    ptp_put16(frame + info->udp_offset + 6, sum);
}

/* ----------------------------------------------------------------------------
 * Residence in correctionField units (2^-16 ns), rounded to nearest
 * ---------------------------------------------------------------------------- */

int64_t zt_ptp_residence_units_c(int64_t residence_ps)
{
    int64_t scaled = residence_ps * 65536;
    if (scaled >= 0)
        return (scaled + 500) / 1000;
    return -((-scaled + 500) / 1000);
}

/* ----------------------------------------------------------------------------
 * Prediction
 * ---------------------------------------------------------------------------- */

static int ptp_predict(const uint8_t *in, int len, int bad_fcs, int mode, int link_delay,
                       int64_t residence_ps, uint8_t *out, int64_t *added_units, double *added_ns)
{
    zt_ptp_info_t info;
    zt_ptp_parse_c(in, len, &info);
    int action = zt_ptp_action_c(&info, mode);

    memcpy(out, in, (size_t)len);
    *added_units = 0;
    *added_ns    = 0.0;

    if (action == ZT_PTP_ACT_CORRECT) {
        int64_t added = zt_ptp_residence_units_c(residence_ps);
        double exact  = (double)residence_ps / 1000.0;
        if ((mode & ZT_PTP_MODE_P2P) && info.msg_type == ZT_PTP_SYNC) {
            added += link_delay;
            exact += (double)link_delay / 65536.0;
        }
        *added_units = added;
        *added_ns    = exact;

        uint8_t *ptp = out + info.ptp_offset;
        int64_t old  = ptp_get64(ptp + 8);
        ptp_put64(ptp + 8, (int64_t)((uint64_t)old + (uint64_t)added));

        if (info.encap == ZT_PTP_ENCAP_IPV4) {
            ptp_put16(out + info.udp_offset + 6, 0);
        } else if (info.encap == ZT_PTP_ENCAP_IPV6) {
            /* Keep the sum: new words in, old words out, difference into the pad */
            uint8_t *comp = ptp + info.msg_length;
            uint32_t sum  = ptp_get16(comp);
            sum = ptp_sum_words(in + info.ptp_offset + 8, 8, sum);
            for (int i = 0; i < 8; i += 2)
                sum += (uint16_t)~ptp_get16(ptp + 8 + i);
            ptp_put16(comp, ptp_fold(sum));
        }
    }

    ptp_write_fcs(out, len, bad_fcs);
    return action;
}

/* ----------------------------------------------------------------------------
 * Check of one egress frame against the prediction
 *
 * Bytes outside correctionField, the IPv6 pad and the FCS must match the
 * prediction exactly. The pad is judged by the UDP checksum and the FCS by
 * its polarity, because the correction itself differs from the prediction
 * within the stamp error.
 * ---------------------------------------------------------------------------- */

#define ZT_PTP_CHECK_OK        -1
#define ZT_PTP_CHECK_LENGTH    -2
#define ZT_PTP_CHECK_FCS       -3
#define ZT_PTP_CHECK_UDP       -4

static int ptp_check(const uint8_t *expected, int len, int action, int bad_fcs,
                     const uint8_t *seen, int seen_len, int64_t *corr_error)
{
    zt_ptp_info_t info;
    zt_ptp_parse_c(expected, len, &info);
    *corr_error = 0;

    if (seen_len != len)
        return ZT_PTP_CHECK_LENGTH;

    int corr_lo = -1, corr_hi = -1, comp_lo = -1, comp_hi = -1;
    if (action == ZT_PTP_ACT_CORRECT) {
        corr_lo = info.ptp_offset + 8;
        corr_hi = corr_lo + 7;
        if (info.encap == ZT_PTP_ENCAP_IPV6) {
            comp_lo = info.ptp_offset + info.msg_length;
            comp_hi = comp_lo + 1;
        }
        *corr_error = (int64_t)((uint64_t)ptp_get64(seen + corr_lo) -
                                (uint64_t)ptp_get64(expected + corr_lo));
    }

    for (int i = 0; i < len - 4; i++) {
        if (i >= corr_lo && i <= corr_hi)
            continue;
        if (i >= comp_lo && i <= comp_hi)
            continue;
        if (expected[i] != seen[i])
            return i;
    }

    if (ptp_fcs_state(seen, len) != (bad_fcs ? 2 : 1))
        return ZT_PTP_CHECK_FCS;

    if (action == ZT_PTP_ACT_CORRECT && info.encap == ZT_PTP_ENCAP_IPV6 &&
        zt_ptp_udp_valid_c(seen, len, &info) != 1)
        return ZT_PTP_CHECK_UDP;

    return ZT_PTP_CHECK_OK;
}

/* ----------------------------------------------------------------------------
 * DPI-C entry points
 * ---------------------------------------------------------------------------- */

int zt_ptp_parse(const unsigned char *frame, int len, int *msg_type, int *encap, int *vlan,
                 int *two_step, int *sequence_id, long long *correction, int *comp_room,
                 int *ptp_offset)
{
    zt_ptp_info_t info;
    int found    = zt_ptp_parse_c(frame, len, &info);
    *msg_type    = info.msg_type;
    *encap       = info.encap;
    *vlan        = info.vlan;
    *two_step    = info.two_step;
    *sequence_id = info.sequence_id;
    *correction  = info.correction;
    *comp_room   = info.comp_room;
    *ptp_offset  = info.ptp_offset;
    return found;
}

int zt_ptp_action(const unsigned char *frame, int len, int mode)
{
    zt_ptp_info_t info;
    zt_ptp_parse_c(frame, len, &info);
    return zt_ptp_action_c(&info, mode);
}

/* Set DA, sequenceId, source port number and correctionField, then fix sums */
void zt_ptp_restamp(unsigned char *frame, int len, int da_index, int sequence_id,
                    int source_port, long long correction, int bad_fcs)
{
    zt_ptp_info_t info;

    if (da_index >= 0) {
        static const uint8_t base[5] = {0x02, 0x5A, 0x54, 0x00, 0x00};
        memcpy(frame, base, 5);
        frame[5] = (uint8_t)da_index;
    }

    if (zt_ptp_parse_c(frame, len, &info)) {
        uint8_t *ptp = frame + info.ptp_offset;
        ptp_put16(ptp + 30, (unsigned)sequence_id);
        ptp_put16(ptp + 28, (unsigned)source_port);
        ptp_put64(ptp + 8, correction);
        if (info.encap == ZT_PTP_ENCAP_IPV4 || info.encap == ZT_PTP_ENCAP_IPV6)
            ptp_udp_checksum_fill(frame, len, &info);
    }
    ptp_write_fcs(frame, len, bad_fcs);
}

/* Recompute the UDP checksum and the FCS after a field was written */
void zt_ptp_fix(unsigned char *frame, int len, int bad_fcs)
{
    zt_ptp_info_t info;
    if (zt_ptp_parse_c(frame, len, &info) &&
        (info.encap == ZT_PTP_ENCAP_IPV4 || info.encap == ZT_PTP_ENCAP_IPV6))
        ptp_udp_checksum_fill(frame, len, &info);
    ptp_write_fcs(frame, len, bad_fcs);
}

/* ============================================================================
 * Frame path hook
 * ============================================================================ */

/* ----------------------------------------------------------------------------
 * Register offsets and limits
 * ---------------------------------------------------------------------------- */

#define REG_TC_MODE          0x0020u
#define REG_GEN_ACTION       0x0024u
#define REG_RR_EPS           0x0028u
#define REG_ADDEND_NS        0x0128u
#define REG_ADDEND_FRAC      0x012Cu
#define PORT_BASE            0x1000u
#define PORT_STRIDE          0x0100u
#define PR_PTP_TC            0x0Cu
#define PR_RX_PHY_LAT        0x14u
#define PR_TX_PHY_LAT        0x18u
#define PR_LINK_DELAY        0x1Cu

#define REASON_PTP_TRAP      3
#define REASON_PTP_COPY      4

#define CORE_PERIOD_FS       16.0e6
#define STATE_SLOTS          65536
#define RATE_SEGMENTS        256

#define CORR_LIMIT_NS        16.0
#define STAMP_LIMIT_NS       4.0

/* Commit to SFD at the MAC, at most 7 cycles, plus the lane offset */
#define COMMIT_WINDOW_FS     (7 * 16000000LL + 8000000LL)

/* Lane offsets are scaled with the counter rate here but not in the design,
 * which differs by 8 ns times 2e-4 at most */
#define STAMP_MODEL_NS       0.005

typedef struct {
    int      valid;
    int      id;
    int      action;
    int      mode;
    int      link_delay;
    int      rx_lat_ns;
} ptp_slot_t;

typedef struct {
    int64_t  start_fs;
    int64_t  addend;      /* 2^-32 ns per cycle */
    int32_t  rr_eps;      /* 2^-41 */
} ptp_rate_segment_t;

static ptp_slot_t         ptp_states[STATE_SLOTS];
static ptp_rate_segment_t ptp_segments[RATE_SEGMENTS];
static int                ptp_segment_count;
static int                ptp_pcap_handle = -1;

/* Grandmaster time per simulation time, when the grandmaster's clock is not
 * the simulation's own */
static double             ptp_gm_scale = 1.0;

/* Run statistics over corrected frames */
static long   ptp_stat_count;
static double ptp_stat_sum;
static double ptp_stat_max;
static double ptp_stamp_max;
static double ptp_residence_max;
static long   ptp_port_count[ZT_MODEL_PORTS];
static double ptp_port_sum[ZT_MODEL_PORTS];
static long   ptp_stat_fail;

static uint32_t ptp_port_reg(int port, uint32_t offset)
{
    return zt_model_reg_value(PORT_BASE + PORT_STRIDE * (uint32_t)port + offset);
}

static int64_t ptp_addend_now(void)
{
    return ((int64_t)(zt_model_reg_value(REG_ADDEND_NS) & 0xFF) << 32) |
           zt_model_reg_value(REG_ADDEND_FRAC);
}

static void ptp_segment_push(int64_t time_fs)
{
    ptp_rate_segment_t next = {time_fs, ptp_addend_now(), (int32_t)zt_model_reg_value(REG_RR_EPS)};
    if (ptp_segment_count > 0) {
        ptp_rate_segment_t *last = &ptp_segments[ptp_segment_count - 1];
        if (last->addend == next.addend && last->rr_eps == next.rr_eps)
            return;
        if (last->start_fs == time_fs) {
            *last = next;
            return;
        }
    }
    if (ptp_segment_count == RATE_SEGMENTS) {
        memmove(ptp_segments, ptp_segments + 1, sizeof(ptp_segments[0]) * (RATE_SEGMENTS - 1));
        ptp_segment_count--;
    }
    ptp_segments[ptp_segment_count++] = next;
}

/* ----------------------------------------------------------------------------
 * Residence from stamp to stamp, times RR
 *
 * Both counters are integrated over the addend and RR_EPS history between the
 * SFD at the receiving MAC and the SFD at the sending MAC, so a change during
 * residence applies only to the time after it. RX_PHY_LAT is scaled by the RR
 * in force when the SFD reaches the MAC. TX_PHY_LAT is scaled by the RR in
 * force at the commit, which the model cannot place closer than the 7 cycles
 * before the SFD leaves the MAC, plus the lane offset. Every RR in force
 * within that window is accepted, so the value is a range, and it is a single
 * value whenever RR_EPS was not written within the window. The lane offset is
 * left in the wire time, which errs by 8 ns times the counter's rate offset.
 * ---------------------------------------------------------------------------- */

static int ptp_segment_at(int64_t time_fs)
{
    int i = 0;

    while (i + 1 < ptp_segment_count && ptp_segments[i + 1].start_fs <= time_fs)
        i++;
    return i;
}

static double ptp_rate_ratio_of(int segment)
{
    if (ptp_segment_count == 0)
        return 1.0;
    return 1.0 + ldexp((double)ptp_segments[segment].rr_eps, -41);
}

/* Lowest and highest RR that can be in force at the commit. A write that
 * takes effect at the commit's own edge may or may not be seen, so the window
 * starts with the segment in force just before its first edge. */
static void ptp_commit_rate_ratio(int64_t mac_sfd_fs, double *low, double *high)
{
    int first = ptp_segment_at(mac_sfd_fs - COMMIT_WINDOW_FS - 1);
    int last  = ptp_segment_at(mac_sfd_fs);

    *low  = ptp_rate_ratio_of(first);
    *high = *low;
    for (int i = first + 1; i <= last; i++) {
        double ratio = ptp_rate_ratio_of(i);
        if (ratio < *low)
            *low = ratio;
        if (ratio > *high)
            *high = ratio;
    }
}

static void ptp_syntonized_range(int64_t in_fs, int64_t out_fs, int rx_lat_ns, int tx_lat_ns,
                                 double rx_lat_true_ns, double tx_lat_true_ns, double *low_ns,
                                 double *high_ns)
{
    int64_t from = in_fs + (int64_t)(rx_lat_true_ns * 1e6);
    int64_t to   = out_fs - (int64_t)(tx_lat_true_ns * 1e6);
    double  rc   = 0.0;
    double  rr   = 0.0;
    double  commit_low, commit_high;

    for (int i = 0; i < ptp_segment_count; i++) {
        int64_t start = ptp_segments[i].start_fs;
        int64_t end   = (i + 1 < ptp_segment_count) ? ptp_segments[i + 1].start_fs : INT64_MAX;
        int64_t lo    = from > start ? from : start;
        int64_t hi    = to < end ? to : end;
        if (hi <= lo)
            continue;
        double cycles    = (double)(hi - lo) / CORE_PERIOD_FS;
        double addend_ns = ldexp((double)ptp_segments[i].addend, -32);
        rc += cycles * addend_ns;
        rr += cycles * addend_ns * ldexp((double)ptp_segments[i].rr_eps, -41);
    }

    double base = rc + rr + (double)rx_lat_ns * ptp_rate_ratio_of(ptp_segment_at(from));
    ptp_commit_rate_ratio(to, &commit_low, &commit_high);
    *low_ns  = base + (double)tx_lat_ns * commit_low;
    *high_ns = base + (double)tx_lat_ns * commit_high;
}

/* Distance of a value from a range, 0 inside it */
static double ptp_outside(double value, double low, double high)
{
    if (value < low)
        return value - low;
    if (value > high)
        return value - high;
    return 0.0;
}

/* ----------------------------------------------------------------------------
 * Hook entry points
 * ---------------------------------------------------------------------------- */

void zt_model_ptp_reset(int64_t time_fs)
{
    memset(ptp_states, 0, sizeof(ptp_states));
    ptp_segment_count = 0;
    ptp_segment_push(time_fs);
    zt_model_ts_reset(time_fs);
}

void zt_model_ptp_reg_write(uint32_t addr, uint32_t data, uint32_t strb, int64_t time_fs)
{
    (void)strb;
    zt_model_ts_reg_write(addr, data, time_fs);
    if (addr == REG_RR_EPS || addr == REG_ADDEND_NS || addr == REG_ADDEND_FRAC)
        ptp_segment_push(time_fs);
}

void zt_model_ptp_ingress(zt_model_frame_t *f)
{
    zt_ptp_info_t info;
    ptp_slot_t  *state = &ptp_states[(unsigned)f->id % STATE_SLOTS];

    memset(state, 0, sizeof(*state));
    f->ptp_state = NULL;
    if (f->in_port >= ZT_MODEL_HOST || !zt_ptp_parse_c(f->data, f->len, &info))
        return;

    int mode          = (int)(zt_model_reg_value(REG_TC_MODE) & 0x3);
    state->valid      = 1;
    state->id         = f->id;
    state->mode       = mode;
    state->action     = zt_ptp_action_c(&info, mode);
    state->link_delay = (int)ptp_port_reg(f->in_port, PR_LINK_DELAY);
    state->rx_lat_ns  = (int)(ptp_port_reg(f->in_port, PR_RX_PHY_LAT) & 0xFFFF);
    f->ptp_state      = state;

    f->tc = (int)(ptp_port_reg(f->in_port, PR_PTP_TC) & 0x7);

    switch (state->action) {
    case ZT_PTP_ACT_DISCARD:
    case ZT_PTP_ACT_TERMINATE:
        f->must = 0;
        f->may  = 0;
        f->drop = 1;
        break;
    case ZT_PTP_ACT_GENERAL: {
        unsigned gen = zt_model_reg_value(REG_GEN_ACTION);
        int shift    = -1;
        if (info.msg_type == ZT_PTP_ANNOUNCE)
            shift = 0;
        else if (info.msg_type == ZT_PTP_SIGNALING)
            shift = 2;
        else if (info.msg_type == ZT_PTP_MANAGEMENT)
            shift = 4;
        if (shift < 0)
            break;
        unsigned choice = (gen >> shift) & 0x3;
        int host        = 1 << ZT_MODEL_HOST;
        if (choice == 1) {
            f->must |= host;
            f->may |= host;
            f->reason[ZT_MODEL_HOST] = REASON_PTP_COPY;
        } else if (choice == 2) {
            f->must                  = host;
            f->may                   = host;
            f->reason[ZT_MODEL_HOST] = REASON_PTP_TRAP;
        } else if (choice == 3) {
            f->must = 0;
            f->may  = 0;
            f->drop = 1;
        }
        break;
    }
    default:
        break;
    }
    zt_model_ts_ingress(f, &info, state->action, mode);
}

static int ptp_same_frame(const uint8_t *expected, const uint8_t *obs, int len,
                          const zt_ptp_info_t *info)
{
    int corr = info->ptp_offset + 8;
    int udp  = info->encap == ZT_PTP_ENCAP_IPV4 ? info->udp_offset + 6 : -1;
    int comp = info->encap == ZT_PTP_ENCAP_IPV6 ? info->ptp_offset + info->msg_length : -1;

    for (int i = 0; i < len - 4; i++) {
        if (i >= corr && i < corr + 8)
            continue;
        if (i == udp || i == udp + 1 || i == comp || i == comp + 1)
            continue;
        if (expected[i] != obs[i])
            return 0;
    }
    return 1;
}

/* A copy cut by a receive error: edited prefix, FCS never good */
static int ptp_short_copy(const zt_model_frame_t *f, const ptp_slot_t *state, const uint8_t *obs,
                          int len, char *msg, int msg_len)
{
    zt_ptp_info_t info;
    zt_ptp_parse_c(f->data, f->len, &info);
    if (state->action != ZT_PTP_ACT_CORRECT)
        return ZT_CHECK_UNHANDLED;
    if (f->err_kind == ZT_ERR_NONE || f->err_kind == ZT_ERR_FCS || len < 8)
        return ZT_CHECK_OTHER;
    for (int i = 0; i < len - 4; i++) {
        int corr = i >= info.ptp_offset + 8 && i < info.ptp_offset + 16;
        int udp  = info.encap == ZT_PTP_ENCAP_IPV4 && (i == info.udp_offset + 6 ||
                                                      i == info.udp_offset + 7);
        int comp = info.encap == ZT_PTP_ENCAP_IPV6 &&
                   (i == info.ptp_offset + info.msg_length || i == info.ptp_offset + info.msg_length + 1);
        if (!corr && !udp && !comp && obs[i] != f->data[i])
            return ZT_CHECK_OTHER;
    }
    if (ptp_fcs_state(obs, len) == 1) {
        snprintf(msg, (size_t)msg_len, "PTP frame %d cut by a receive error sent with a good FCS",
                 f->id);
        return ZT_CHECK_MISMATCH;
    }
    return ZT_CHECK_PASS;
}

int zt_model_ptp_check(const zt_model_frame_t *f, int port, const uint8_t *obs, int len,
                       int64_t sfd_fs, int tx_er, char *msg, int msg_len)
{
    const ptp_slot_t *state = (const ptp_slot_t *)f->ptp_state;
    zt_ptp_info_t info;
    uint8_t expected[ZT_MODEL_MAX_BYTES];
    int64_t added_units;
    double  added_ns;

    if (!state || !state->valid || state->id != f->id || port >= ZT_MODEL_HOST)
        return ZT_CHECK_UNHANDLED;
    if (len > ZT_MODEL_MAX_BYTES || len > f->len)
        return state->action == ZT_PTP_ACT_CORRECT ? ZT_CHECK_OTHER : ZT_CHECK_UNHANDLED;
    if (len < f->len)
        return ptp_short_copy(f, state, obs, len, msg, msg_len);

    zt_ptp_parse_c(f->data, f->len, &info);
    int64_t residence_fs = sfd_fs - f->sfd_fs;
    int64_t residence_ps = (int64_t)llround((double)residence_fs * ptp_gm_scale / 1000.0);
    int action = ptp_predict(f->data, f->len, f->bad_fcs, state->mode, state->link_delay,
                         residence_ps, expected, &added_units, &added_ns);

    if (!ptp_same_frame(expected, obs, len, &info))
        return state->action == ZT_PTP_ACT_CORRECT ? ZT_CHECK_OTHER : ZT_CHECK_UNHANDLED;

    /* Two-step table: inserts when an event leaves, lookups of Follow_Up and Delay_Resp */
    if (state->action == ZT_PTP_ACT_TWO_STEP) {
        int ld_units = (state->mode & ZT_PTP_MODE_P2P) && info.msg_type == ZT_PTP_SYNC ? state->link_delay : 0;
        int tx_lat   = (int)(ptp_port_reg(port, PR_TX_PHY_LAT) & 0xFFFF);
        double low, high;

        /* The table check takes one value, the middle of the range. The range
         * is wide only when RR_EPS was written within the commit window, which
         * the tests avoid for two-step events with a long TX_PHY_LAT. */
        ptp_syntonized_range(f->sfd_fs, sfd_fs, state->rx_lat_ns, tx_lat, state->rx_lat_ns, tx_lat, &low,
                             &high);
        double counters = 0.5 * (low + high) + (double)ld_units / 65536.0;
        zt_model_ts_event_left(f, &info, port, sfd_fs, (double)residence_ps / 1000.0 + (double)ld_units / 65536.0,
                               counters, zt_ptp_residence_units_c(residence_ps) + ld_units);
    }
    if (zt_model_ts_owns(f, &info))
        return zt_model_ts_check(f, &info, port, obs, len, sfd_fs, tx_er, ptp_pcap_handle, msg, msg_len);

    int64_t in_corr   = info.correction;
    int64_t seen_corr = ptp_get64(obs + info.ptp_offset + 8);
    int udp = 0;
    if (action != ZT_PTP_ACT_FORWARD && info.encap == ZT_PTP_ENCAP_IPV4)
        udp = action == ZT_PTP_ACT_CORRECT ? 2 : 1;
    else if (action != ZT_PTP_ACT_FORWARD && info.encap == ZT_PTP_ENCAP_IPV6)
        udp = 1;
    if (ptp_pcap_handle >= 0)
        zt_pcap_write(ptp_pcap_handle, obs, len, (long long)(sfd_fs / 1000), port, info.msg_type,
                      info.sequence_id, action,
                      (long long)((uint64_t)in_corr + (uint64_t)added_units),
                      (long long)seen_corr, f->bad_fcs ? 2 : 1, udp);

    if (action != ZT_PTP_ACT_CORRECT)
        return ZT_CHECK_UNHANDLED;

    int64_t error_units;
    int result = ptp_check(expected, len, action, f->bad_fcs || tx_er, obs, len, &error_units);

    /* Accuracy against true residence, and the counter invariant */
    double seen_added = (double)((int64_t)((uint64_t)seen_corr - (uint64_t)in_corr)) / 65536.0;
    double error_ns   = seen_added - added_ns;
    int    ld         = ((state->mode & ZT_PTP_MODE_P2P) && info.msg_type == ZT_PTP_SYNC)
                            ? state->link_delay : 0;
    int    tx_lat_ns  = (int)(ptp_port_reg(port, PR_TX_PHY_LAT) & 0xFFFF);
    double low, high;
    ptp_syntonized_range(f->sfd_fs, sfd_fs, state->rx_lat_ns, tx_lat_ns, state->rx_lat_ns, tx_lat_ns, &low,
                         &high);
    low  += (double)ld / 65536.0;
    high += (double)ld / 65536.0;
    double stamp_ns   = ptp_outside(seen_added, low, high);

    ptp_stat_count++;
    ptp_stat_sum += error_ns;
    if (added_ns > ptp_residence_max)
        ptp_residence_max = added_ns;
    ptp_port_count[f->in_port]++;
    ptp_port_sum[f->in_port] += error_ns;
    if (fabs(error_ns) > ptp_stat_max)
        ptp_stat_max = fabs(error_ns);
    if (fabs(stamp_ns) > ptp_stamp_max)
        ptp_stamp_max = fabs(stamp_ns);

    if (result != ZT_PTP_CHECK_OK) {
        ptp_stat_fail++;
        if (result == ZT_PTP_CHECK_FCS)
            snprintf(msg, (size_t)msg_len, "PTP type %d seq %u: FCS polarity wrong (bad_fcs %d)",
                     info.msg_type, info.sequence_id, f->bad_fcs);
        else if (result == ZT_PTP_CHECK_UDP)
            snprintf(msg, (size_t)msg_len, "PTP type %d seq %u: IPv6 UDP checksum invalid",
                     info.msg_type, info.sequence_id);
        else
            snprintf(msg, (size_t)msg_len, "PTP type %d seq %u: byte %d differs", info.msg_type,
                     info.sequence_id, result);
        return ZT_CHECK_MISMATCH;
    }
    if (fabs(error_ns) > CORR_LIMIT_NS) {
        ptp_stat_fail++;
        snprintf(msg, (size_t)msg_len,
                 "PTP type %d seq %u port %d->%d: correction error %.3f ns (added %.3f, "
                 "residence %.3f ns)", info.msg_type, info.sequence_id, f->in_port, port,
                 error_ns, seen_added, added_ns);
        return ZT_CHECK_MISMATCH;
    }
    if (fabs(stamp_ns) > STAMP_LIMIT_NS + STAMP_MODEL_NS + ldexp(1.0, -15)) {
        ptp_stat_fail++;
        snprintf(msg, (size_t)msg_len,
                 "PTP type %d seq %u port %d->%d: added %.4f ns, counters give %.4f to %.4f ns "
                 "(outside by %.4f ns)", info.msg_type, info.sequence_id, f->in_port, port,
                 seen_added, low, high, stamp_ns);
        return ZT_CHECK_MISMATCH;
    }
    return ZT_CHECK_PASS;
}

/* ----------------------------------------------------------------------------
 * Test controls
 * ---------------------------------------------------------------------------- */

int zt_ptp_pcap_open(const char *path)
{
    if (ptp_pcap_handle >= 0)
        zt_pcap_close(ptp_pcap_handle);
    ptp_pcap_handle = zt_pcap_open(path);
    return ptp_pcap_handle >= 0;
}

void zt_ptp_gm_ppm(double ppm)
{
    ptp_gm_scale = 1.0 + ppm * 1.0e-6;
}

/* Expected correction between two wire times, for frames the tests check, as
 * the range of the commit window */
void zt_ptp_syntonized_range(long long in_fs, long long out_fs, int rx_lat_ns, int tx_lat_ns,
                             double rx_lat_true_ns, double tx_lat_true_ns, double *low_ns,
                             double *high_ns)
{
    ptp_syntonized_range(in_fs, out_fs, rx_lat_ns, tx_lat_ns, rx_lat_true_ns, tx_lat_true_ns, low_ns,
                         high_ns);
}

/* Open capture for frames checked outside this file, -1 when none */
int zt_ptp_pcap_handle(void)
{
    return ptp_pcap_handle;
}

void zt_ptp_pcap_close(void)
{
    if (ptp_pcap_handle >= 0)
        zt_pcap_close(ptp_pcap_handle);
    ptp_pcap_handle = -1;
}

void zt_ptp_stats_clear(void)
{
    ptp_stat_count = 0;
    ptp_stat_sum   = 0.0;
    ptp_stat_max   = 0.0;
    ptp_stamp_max  = 0.0;
    ptp_residence_max = 0.0;
    memset(ptp_port_count, 0, sizeof(ptp_port_count));
    memset(ptp_port_sum, 0, sizeof(ptp_port_sum));
    ptp_stat_fail  = 0;
}

void zt_ptp_stats(int *count, int *failures, double *max_ns, double *mean_ns, double *stamp_ns,
                  double *residence_max_ns)
{
    *residence_max_ns = ptp_residence_max;
    *count    = (int)ptp_stat_count;
    *failures = (int)ptp_stat_fail;
    *max_ns   = ptp_stat_max;
    *mean_ns  = ptp_stat_count ? ptp_stat_sum / (double)ptp_stat_count : 0.0;
    *stamp_ns = ptp_stamp_max;
}

void zt_ptp_port_stats(int port, int *count, double *mean_ns)
{
    *count   = 0;
    *mean_ns = 0.0;
    if (port < 0 || port >= ZT_MODEL_PORTS)
        return;
    *count = (int)ptp_port_count[port];
    if (ptp_port_count[port])
        *mean_ns = ptp_port_sum[port] / (double)ptp_port_count[port];
}
