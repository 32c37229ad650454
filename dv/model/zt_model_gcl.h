/* ============================================================================
 * zt_model_gcl.h : gate window and stream filter model interface
 * ============================================================================ */

#ifndef ZT_MODEL_GCL_H
#define ZT_MODEL_GCL_H

#include <stdint.h>
#include "zt_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* A frame ended by the stream filter for exceeding its maximum SDU */
#define ZT_ERR_SDU 6

/* ----------------------------------------------------------------------------
 * Frame path hooks
 * ---------------------------------------------------------------------------- */

int  zt_model_gcl_check(const zt_model_frame_t *f, int port, const uint8_t *obs, int len, int tx_er, char *msg,
                        int msg_len);
void zt_model_psf_reset(void);
void zt_model_psf_decide(zt_model_frame_t *f, int sh, int *must, int *may, int hints);

/* ----------------------------------------------------------------------------
 * Gate windows, DPI
 * ---------------------------------------------------------------------------- */

void        zt_gcl_model_reset(void);
void        zt_gcl_model_entry(int port, int index, int gates, int interval);
void        zt_gcl_model_admin(int port, long long base_ns, long long cycle_ns, long long ext_ns, int len);
long long   zt_gcl_model_change_time(int port, long long t_ns);
void        zt_gcl_model_swap(int port, long long s_ns);
void        zt_gcl_model_unswap(int port);
void        zt_gcl_model_max_sdu(int port, int cls, int bytes);
void        zt_gcl_model_cbs(int port, int cls, int enabled, int idle_slope, long long enable_fs);
void        zt_gcl_model_tod_map(long long sim_fs, long long tod_ns);
long long   zt_gcl_model_tod(long long sim_fs);
int         zt_gcl_model_gates(int port, long long tod_ns, long long *next_ns);
long long   zt_gcl_model_next_edge(int port, int cls, long long tod_ns, int want_open);
int         zt_gcl_model_check(int port, int cls, long long first_fs, int len, int map_from, int map_to);
int         zt_gcl_model_map_count(void);
double      zt_gcl_model_cbs_frame(int port, int cls, long long first_fs, int len);
double      zt_gcl_model_cbs_worst(int port, int cls);
void        zt_gcl_model_replay_start(int port, int cls, long long from_fs);
int         zt_gcl_model_replay_frame(int port, int cls, long long first_fs, int len);
double      zt_gcl_model_replay_room(int port, int *shaped, int *lower, int *skipped);
void        zt_gcl_model_replay_stop(int port);
const char *zt_gcl_model_message(void);
void        zt_gcl_model_stats(int *checked, int *overruns, long long *worst_end_ns);

/* ----------------------------------------------------------------------------
 * Stream filters, DPI
 * ---------------------------------------------------------------------------- */

void zt_psf_model_filter(int index, int data0, int data1);
void zt_psf_model_meter(int index, int data0, int data1, int data2, int data3, long long time_fs);
void zt_psf_model_gate_states(int states, int ipv_word0, int ipv_word1, int ipv_word2, int ipv_word3);
void zt_psf_model_unblock(int index);
void zt_psf_model_sg_entry(int index, int states, int interval_ns);
void zt_psf_model_sg_swap(int len, long long cycle_ns, long long swap_ns);
void zt_psf_model_decision_late(int cycles);
void zt_psf_model_plan_filter(int index, int data0, int data1, long long from_fs, long long to_fs);
void zt_psf_model_plan_meter(int index, int data0, int data1, int data2, int data3, long long from_fs,
                             long long to_fs);
void zt_psf_model_plan_gates(int states, long long from_fs, long long to_fs);
void zt_psf_model_counters(int index, int *values);
void zt_psf_model_counter_range(int index, int word, int *lo, int *hi);
void zt_psf_model_clear(int index);
int  zt_psf_model_blocked(int index);
void zt_psf_model_drops(int port, int *sgate, int *meter, int *sdu);

#ifdef __cplusplus
}
#endif

#endif
