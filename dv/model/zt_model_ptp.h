/* ============================================================================
 * zt_model_ptp.h : transparent clock reference model
 * ============================================================================ */

#ifndef ZT_MODEL_PTP_H
#define ZT_MODEL_PTP_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Limits and codes
 * ---------------------------------------------------------------------------- */

#define ZT_PTP_MAX_FRAME      2048

#define ZT_PTP_ENCAP_NONE     0
#define ZT_PTP_ENCAP_L2       1
#define ZT_PTP_ENCAP_IPV4     2
#define ZT_PTP_ENCAP_IPV6     3

#define ZT_PTP_SYNC           0x0
#define ZT_PTP_DELAY_REQ      0x1
#define ZT_PTP_PDELAY_REQ     0x2
#define ZT_PTP_PDELAY_RESP    0x3
#define ZT_PTP_FOLLOW_UP      0x8
#define ZT_PTP_DELAY_RESP     0x9
#define ZT_PTP_PDELAY_RESP_FU 0xA
#define ZT_PTP_ANNOUNCE       0xB
#define ZT_PTP_SIGNALING      0xC
#define ZT_PTP_MANAGEMENT     0xD

#define ZT_PTP_MODE_P2P       0x1
#define ZT_PTP_MODE_TWO_STEP  0x2

/* Egress action of one message */
#define ZT_PTP_ACT_FORWARD    0   /* not a recognized PTP message, bytes unchanged */
#define ZT_PTP_ACT_CORRECT    1   /* corrected in-line */
#define ZT_PTP_ACT_UNCORR     2   /* recognized event message, forwarded uncorrected */
#define ZT_PTP_ACT_GENERAL    3   /* general message, forwarded unchanged */
#define ZT_PTP_ACT_DISCARD    4   /* discarded, PTP_DISCARDED */
#define ZT_PTP_ACT_TERMINATE  5   /* terminated by the peer-delay engine */
#define ZT_PTP_ACT_TWO_STEP   6   /* correction goes to the two-step table only */

/* ----------------------------------------------------------------------------
 * Parsed message
 * ---------------------------------------------------------------------------- */

typedef struct {
    int      encap;
    int      vlan;
    int      ptp_offset;
    int      udp_offset;
    int      ip_offset;
    int      msg_type;
    int      version_ok;
    int      two_step;
    int      msg_length;
    int      comp_room;
    uint16_t sequence_id;
    int64_t  correction;
} zt_ptp_info_t;

/* ----------------------------------------------------------------------------
 * C interface
 *
 * The DPI entry points are declared here with C linkage, because one of the
 * simulators compiles the .c files as C++.
 * ---------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif

int      zt_ptp_parse_c(const uint8_t *frame, int len, zt_ptp_info_t *info);
int      zt_ptp_action_c(const zt_ptp_info_t *info, int mode);
uint32_t zt_ptp_crc32_c(const uint8_t *data, int len);
uint16_t zt_ptp_udp_sum_c(const uint8_t *frame, int len, const zt_ptp_info_t *info);
int      zt_ptp_udp_valid_c(const uint8_t *frame, int len, const zt_ptp_info_t *info);
int64_t  zt_ptp_residence_units_c(int64_t residence_ps);

int  zt_pcap_open(const char *path);
void zt_pcap_write(int handle, const unsigned char *frame, int len, long long time_ps, int port,
                   int msg_type, int sequence_id, int action, long long expected_units,
                   long long seen_units, int fcs, int udp);
void zt_pcap_close(int handle);

int       zt_ptp_parse(const unsigned char *frame, int len, int *msg_type, int *encap, int *vlan,
                       int *two_step, int *sequence_id, long long *correction, int *comp_room,
                       int *ptp_offset);
int       zt_ptp_action(const unsigned char *frame, int len, int mode);
void      zt_ptp_restamp(unsigned char *frame, int len, int da_index, int sequence_id,
                         int source_port, long long correction, int bad_fcs);
int       zt_ptp_pcap_open(const char *path);
void      zt_ptp_pcap_close(void);
int       zt_ptp_pcap_handle(void);
void      zt_ptp_gm_ppm(double ppm);
void      zt_ptp_syntonized_range(long long in_fs, long long out_fs, int rx_lat_ns, int tx_lat_ns,
                                  double rx_lat_true_ns, double tx_lat_true_ns, double *low_ns,
                                  double *high_ns);
void      zt_ptp_stats_clear(void);
void      zt_ptp_stats(int *count, int *failures, double *max_ns, double *mean_ns,
                       double *stamp_ns, double *residence_max_ns);
void      zt_ptp_fix(unsigned char *frame, int len, int bad_fcs);
void      zt_ptp_port_stats(int port, int *count, double *mean_ns);

#ifdef __cplusplus
}
#endif

#endif
