// =============================================================================
// servo_model.c : double-precision reference of the servo loop
// =============================================================================

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define UNIT_NS   65536.0
#define PHASE_MOD ((int64_t)1000000000 << 16)
#define SET_GUARD 2048
#define MAX_UPD   64

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------

typedef struct {
  int    kind;
  double theta;
  double slew;
  double adj;
  int    updates;
} update_t;

typedef struct {
  int     p2p, filt, dreq_n, lock_count;
  double  kp, ki, slew_max, adj_range, lock_bound, limit;
  int64_t timeout;
} config_t;

static config_t cfg;
static double   link_delay;

static struct {
  int      en;
  double   adj, slew, prev_slew;
  int      updates;
  int      locked, stopped, timed_out, lock_run;
  int64_t  set_cycle, last_paired;
  int      pend_valid;
  int      pend_seq;
  uint64_t pend_src_hi, pend_src_lo;
  int64_t  pend_corr;
  int64_t  pend_t2_sec, pend_t2_ns, pend_t2_sub;
  int64_t  pend_phase;
  int      ms_valid;
  double   ms;
  int64_t  ms_phase;
  int      dreq_state, dreq_seq, next_seq, dreq_count;
  int64_t  t3_sec, t3_ns, t3_sub, t3_phase;
  int      delay_valid;
  double   delay;
  double   last_theta;
  int      paired_count;
  update_t queue[MAX_UPD];
  int      head, tail;
} m;

enum { UPD_HOLD = 0, UPD_LOOP = 1, UPD_WRITE = 2 };
enum { DREQ_IDLE = 0, DREQ_SENT_WAIT = 1, DREQ_RESP_WAIT = 2 };

static void push(int kind) {
  update_t *u = &m.queue[m.tail % MAX_UPD];
  u->kind = kind;
  u->theta = m.last_theta;
  u->slew = m.slew;
  u->adj = m.adj;
  u->updates = m.updates;
  m.tail++;
}

static double clamp(double x, double lim) {
  return x > lim ? lim : (x < -lim ? -lim : x);
}

// Exact stamp minus timestamp minus correction, far outside -4 to 3 seconds
static double diff(int64_t xs, int64_t xn, int64_t xu, int64_t ys, int64_t yn, __int128 c,
                   int *far) {
  int64_t dsec = xs - ys;
  *far = dsec < -4 || dsec > 3;
  __int128 v = ((__int128)dsec * 1000000000 + (xn - yn)) * 65536 + xu - c;
  return (double)v;
}

static int64_t phase_of(int64_t tn, int64_t tu, int64_t rn, int64_t ru) {
  int64_t p = (tn * 65536 + tu) - (rn * 65536 + ru);
  return ((p % PHASE_MOD) + PHASE_MOD) % PHASE_MOD;
}

static int blocked(int64_t cycle) {
  return m.set_cycle >= 0 && cycle >= m.set_cycle && cycle <= m.set_cycle + SET_GUARD;
}

// -----------------------------------------------------------------------------
// Configuration and software
// -----------------------------------------------------------------------------

void sm_config(int p2p, int filt, int dreq_n, double kp, double ki, double slew_max,
               double adj_range, double lock_bound, int lock_count, double limit,
               long long timeout) {
  cfg.p2p = p2p;
  cfg.filt = filt;
  cfg.dreq_n = dreq_n == 0 ? 1 : dreq_n;
  cfg.kp = kp;
  cfg.ki = ki;
  cfg.slew_max = slew_max;
  cfg.adj_range = adj_range;
  cfg.lock_bound = lock_bound;
  cfg.lock_count = lock_count == 0 ? 1 : lock_count;
  cfg.limit = limit;
  cfg.timeout = timeout;
}

void sm_reset(void) {
  memset(&m, 0, sizeof(m));
  m.set_cycle = -1;
}

void sm_enable(long long cycle) {
  m.en = 1;
  m.slew = 0;
  m.updates = 0;
  m.locked = m.stopped = m.timed_out = m.lock_run = 0;
  m.pend_valid = m.ms_valid = m.delay_valid = 0;
  m.dreq_state = DREQ_IDLE;
  m.dreq_count = 0;
  m.last_paired = cycle;
  m.set_cycle = -1;
  push(UPD_HOLD);
}

void sm_adjust(double value) {
  m.adj = value;
  m.updates = 0;
  push(UPD_WRITE);
}

// ADJUST written while the last loop update is computed: the write goes out
// first with the old slew, and the update then keeps the written value
void sm_adjust_in_flight(double value) {
  if (m.tail == m.head) return;
  update_t loop = m.queue[(m.tail - 1) % MAX_UPD];
  m.tail--;
  double slew = m.slew;
  m.adj = value;
  m.updates = 0;
  m.slew = m.prev_slew;
  push(UPD_WRITE);
  m.slew = slew;
  loop.adj = value;
  loop.updates = 0;
  m.queue[m.tail % MAX_UPD] = loop;
  m.tail++;
}

void sm_rearm(void) { m.stopped = 0; }

void sm_tod_set(long long cycle) {
  m.set_cycle = cycle;
  m.pend_valid = 0;
  m.ms_valid = 0;
  m.dreq_state = DREQ_IDLE;
  m.dreq_count = 0;
  m.locked = 0;
  m.lock_run = 0;
  m.slew = 0;
  push(UPD_HOLD);
}

// Time-outs up to this cycle
void sm_advance(long long cycle) {
  if (m.en && cfg.timeout != 0 && !m.timed_out && cycle - m.last_paired >= cfg.timeout) {
    m.timed_out = 1;
    m.locked = 0;
    m.lock_run = 0;
    m.slew = 0;
    push(UPD_HOLD);
  }
}

// -----------------------------------------------------------------------------
// Offset and loop
// -----------------------------------------------------------------------------

static void paired(long long cycle, double ms, int far, int64_t phase) {
  sm_advance(cycle);
  m.paired_count++;
  m.last_paired = cycle;
  m.timed_out = 0;
  m.ms_valid = !far;
  m.ms = ms;
  m.ms_phase = phase;

  int request = 0;
  if (!cfg.p2p) {
    request = m.dreq_count == 0;
    m.dreq_count = (m.dreq_count + 1 >= cfg.dreq_n) ? 0 : m.dreq_count + 1;
  }
  if (request) {
    m.dreq_state = DREQ_SENT_WAIT;
    m.dreq_seq = m.next_seq;
    m.next_seq = (m.next_seq + 1) & 0xFFFF;
  }

  double d = 0;
  int ready = 1;
  if (cfg.p2p) {
    d = link_delay;
  } else if (m.delay_valid) {
    d = m.delay;
  } else {
    ready = 0;
  }
  double theta = ms - d;
  m.last_theta = theta;

  int over = far || fabs(theta) > cfg.limit * UNIT_NS;
  if (over) {
    if (!m.stopped) {
      m.stopped = 1;
      m.locked = 0;
      m.lock_run = 0;
      m.slew = 0;
      push(UPD_HOLD);
    }
    return;
  }
  if (!ready || m.stopped) {
    return;
  }

  if (fabs(theta) <= cfg.lock_bound * UNIT_NS) {
    if (m.lock_run + 1 >= cfg.lock_count) m.locked = 1;
    if (m.lock_run < 0xFFFF) m.lock_run++;
  } else {
    m.locked = 0;
    m.lock_run = 0;
  }

  m.prev_slew = m.slew;
  m.slew = clamp(-theta * cfg.kp / 16777216.0, cfg.slew_max);
  m.adj = clamp(m.adj - theta * cfg.ki / 16777216.0, cfg.adj_range);
  m.updates++;
  push(UPD_LOOP);
}

void sm_set_link_delay(double units) { link_delay = units; }

// -----------------------------------------------------------------------------
// Records
// -----------------------------------------------------------------------------

void sm_sync(long long cycle, int seq, int two_step, long long src_hi, long long src_lo,
             long long corr, long long t1_sec, long long t1_ns, long long t2_sec,
             long long t2_ns, long long t2_sub, long long rc_ns, long long rc_sub) {
  if (!m.en || blocked(cycle)) return;
  int64_t phase = phase_of(t2_ns, t2_sub, rc_ns, rc_sub);
  if (two_step) {
    m.pend_valid = 1;
    m.pend_seq = seq;
    m.pend_src_hi = src_hi;
    m.pend_src_lo = src_lo;
    m.pend_corr = corr;
    m.pend_t2_sec = t2_sec;
    m.pend_t2_ns = t2_ns;
    m.pend_t2_sub = t2_sub;
    m.pend_phase = phase;
    return;
  }
  int far;
  double ms = diff(t2_sec, t2_ns, t2_sub, t1_sec, t1_ns, (__int128)corr, &far);
  paired(cycle, ms, far, phase);
}

void sm_follow_up(long long cycle, int seq, long long src_hi, long long src_lo, long long corr,
                  long long t1_sec, long long t1_ns) {
  if (!m.en || blocked(cycle)) return;
  if (!m.pend_valid || seq != m.pend_seq || (uint64_t)src_hi != m.pend_src_hi ||
      (uint64_t)src_lo != m.pend_src_lo) {
    return;
  }
  m.pend_valid = 0;
  int far;
  double ms = diff(m.pend_t2_sec, m.pend_t2_ns, m.pend_t2_sub, t1_sec, t1_ns,
                   (__int128)m.pend_corr + corr, &far);
  paired(cycle, ms, far, m.pend_phase);
}

// Expected sequenceId of a Delay_Req request, -1 when none is expected
int sm_dreq_seq(void) {
  return m.dreq_state == DREQ_SENT_WAIT ? m.dreq_seq : -1;
}

void sm_dreq_sent(long long cycle, int seq, long long t3_sec, long long t3_ns, long long t3_sub,
                  long long tod_ns, long long tod_sub, long long rc_ns, long long rc_sub) {
  if (!m.en || blocked(cycle)) return;
  if (m.dreq_state != DREQ_SENT_WAIT || seq != m.dreq_seq) return;
  m.dreq_state = DREQ_RESP_WAIT;
  m.t3_sec = t3_sec;
  m.t3_ns = t3_ns;
  m.t3_sub = t3_sub;
  m.t3_phase = phase_of(tod_ns, tod_sub, rc_ns, rc_sub);
}

void sm_delay_resp(long long cycle, int seq, int own, long long corr, long long t4_sec,
                   long long t4_ns) {
  if (!m.en || blocked(cycle)) return;
  if (m.dreq_state != DREQ_RESP_WAIT || seq != m.dreq_seq || !own) return;
  m.dreq_state = DREQ_IDLE;
  int far;
  double q = diff(m.t3_sec, m.t3_ns, m.t3_sub, t4_sec, t4_ns, -(__int128)corr, &far);
  if (far || !m.ms_valid) return;
  int64_t dphase = m.t3_phase - m.ms_phase;
  if (dphase >= PHASE_MOD / 2) dphase -= PHASE_MOD;
  if (dphase < -PHASE_MOD / 2) dphase += PHASE_MOD;
  double raw = (m.ms - q + (double)dphase) / 2.0;
  if (!m.delay_valid) {
    m.delay = raw;
  } else {
    m.delay += (raw - m.delay) / (double)(1 << cfg.filt);
  }
  m.delay_valid = 1;
}

// -----------------------------------------------------------------------------
// Expected updates and status
// -----------------------------------------------------------------------------

int sm_next_update(long long cycle, int *kind, double *theta, double *slew, double *adj,
                   int *updates) {
  sm_advance(cycle);
  if (m.head == m.tail) return 0;
  update_t *u = &m.queue[m.head % MAX_UPD];
  *kind = u->kind;
  *theta = u->theta;
  *slew = u->slew;
  *adj = u->adj;
  *updates = u->updates;
  m.head++;
  return 1;
}

int sm_locked(void) { return m.locked; }
int sm_stopped(void) { return m.stopped; }
int sm_timed_out(void) { return m.timed_out; }
double sm_delay(void) { return m.delay; }
double sm_last_theta(void) { return m.last_theta; }
double sm_slew(void) { return m.slew; }
double sm_adj(void) { return m.adj; }
int sm_paired_count(void) { return m.paired_count; }

#ifdef __cplusplus
}
#endif
