/* ============================================================================
 * zt_model_ts.h : two-step table reference model
 * ============================================================================ */

#ifndef ZT_MODEL_TS_H
#define ZT_MODEL_TS_H

#include <stdint.h>

#include "zt_model.h"
#include "zt_model_ptp.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Hooks of the transparent clock model
 * ---------------------------------------------------------------------------- */

void zt_model_ts_reset(int64_t time_fs);
void zt_model_ts_reg_write(uint32_t addr, uint32_t data, int64_t time_fs);
void zt_model_ts_ingress(zt_model_frame_t *f, const zt_ptp_info_t *info, int action, int mode);
void zt_model_ts_event_left(const zt_model_frame_t *f, const zt_ptp_info_t *info, int port,
                            int64_t sfd_fs, double true_ns, double counter_ns, int64_t units);
int  zt_model_ts_owns(const zt_model_frame_t *f, const zt_ptp_info_t *info);
int  zt_model_ts_check(const zt_model_frame_t *f, const zt_ptp_info_t *info, int port,
                       const uint8_t *obs, int len, int64_t sfd_fs, int tx_er, int pcap,
                       char *msg, int msg_len);

/* ----------------------------------------------------------------------------
 * DPI functions
 * ---------------------------------------------------------------------------- */

void zt_ts_enable(int on);
int  zt_ts_set_of(int is_dreq, int domain, const unsigned char *port_id, int seq_id, int port);
void zt_ts_lookahead(long long time_fs);
void zt_ts_gm_port(int port);
void zt_ts_stats(int *count, double *max_ns, double *mean_ns, double *stamp_ns,
                 double *residence_ns, int *hits, int *misses);
void zt_ts_stats_clear(void);
int  zt_ts_undecided(void);
void zt_ts_counter(int kind, int port, long long time_fs, int *lo, int *hi);
int  zt_ts_occupancy(long long time_fs, int *lo, int *hi);
int  zt_ts_entry(int set, int way, int *valid, int *is_dreq, int *port, int *domain, int *seq_id,
                 long long *value);

#ifdef __cplusplus
}
#endif

#endif
