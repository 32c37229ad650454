/* ============================================================================
 * zt_model_servo.c : double-precision servo and peer-delay models
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "zt_model_ptp.h"

/* ----------------------------------------------------------------------------
 * DPI interface
 *
 * Declared with C linkage, because one of the simulators compiles the .c
 * files as C++.
 * ---------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif

void   zt_servo_model_config(double kp, double ki, double slew_max, double addend_range,
                             double lock_bound_ns, int lock_count, double offset_limit_ns,
                             int delay_filt);
void   zt_servo_model_enable(void);
void   zt_servo_model_adjust(double adj);
int    zt_servo_model_update(double theta_units, double *slew, double *adj, int *locked,
                             int *stopped, int *updates);
void   zt_servo_model_rearm(void);
double zt_servo_model_delay(double ms_units, double q_units, double dphi_units);
void   zt_servo_loop_start(double offset_ns, double gm_ppm);
double zt_servo_loop_theta(void);
void   zt_servo_loop_advance(double cycles);
void   zt_servo_loop_step_rate(double gm_ppm);
double zt_pdly_filter(int first, double mld_units, double delay_units, int shift);
void   zt_local_pcap(const unsigned char *frame, int len, long long time_ps, int port,
                     int msg_type, int sequence_id, int corrected, long long expected,
                     long long seen, int fcs);

#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * Loop state
 *
 * Gains are plain numbers (KP / 2^24), SLEW and ADJ are in 2^-32 ns per
 * cycle, theta and D in 2^-16 ns, all kept without rounding.
 * ---------------------------------------------------------------------------- */

typedef struct {
    double kp;
    double ki;
    double slew_max;
    double addend_range;
    double lock_bound;     /* 2^-16 ns */
    int    lock_count;
    double offset_limit;   /* 2^-16 ns */
    int    delay_filt;

    double adj;
    double slew;
    double delay;
    int    delay_valid;
    int    count;
    int    locked;
    int    stopped;
    int    updates;
} servo_model_t;

static servo_model_t servo;

static double servo_clamp(double value, double limit)
{
    if (value > limit)
        return limit;
    if (value < -limit)
        return -limit;
    return value;
}

void zt_servo_model_config(double kp, double ki, double slew_max, double addend_range,
                           double lock_bound_ns, int lock_count, double offset_limit_ns,
                           int delay_filt)
{
    servo.kp           = kp / 16777216.0;
    servo.ki           = ki / 16777216.0;
    servo.slew_max     = slew_max;
    servo.addend_range = addend_range;
    servo.lock_bound   = lock_bound_ns * 65536.0;
    servo.lock_count   = lock_count ? lock_count : 1;
    servo.offset_limit = offset_limit_ns * 65536.0;
    servo.delay_filt   = delay_filt;
}

/* CTRL.EN rising: the loop state is cleared, ADJ is kept */
void zt_servo_model_enable(void)
{
    servo.slew        = 0.0;
    servo.delay       = 0.0;
    servo.delay_valid = 0;
    servo.count       = 0;
    servo.locked      = 0;
    servo.stopped     = 0;
    servo.updates     = 0;
}

/* ADJUST write: loaded unclamped, and the rounding count restarts */
void zt_servo_model_adjust(double adj)
{
    servo.adj     = adj;
    servo.updates = 0;
}

void zt_servo_model_rearm(void)
{
    servo.stopped = 0;
}

/* One paired Sync with its offset. Returns 1 when the loop was updated. */
int zt_servo_model_update(double theta_units, double *slew, double *adj, int *locked,
                          int *stopped, int *updates)
{
    int updated = 0;

    if (fabs(theta_units) > servo.offset_limit) {
        if (!servo.stopped) {
            servo.stopped = 1;
            servo.slew    = 0.0;
        }
        servo.locked = 0;
        servo.count  = 0;
    } else if (!servo.stopped) {
        double p = theta_units * servo.kp;
        double i = theta_units * servo.ki;
        servo.slew = servo_clamp(-p, servo.slew_max);
        servo.adj  = servo_clamp(servo.adj - i, servo.addend_range);
        servo.updates++;
        updated = 1;
        if (fabs(theta_units) <= servo.lock_bound) {
            servo.count++;
            if (servo.count >= servo.lock_count)
                servo.locked = 1;
        } else {
            servo.count  = 0;
            servo.locked = 0;
        }
    }

    *slew    = servo.slew;
    *adj     = servo.adj;
    *locked  = servo.locked;
    *stopped = servo.stopped;
    *updates = servo.updates;
    return updated;
}

/* Filtered path delay from one exchange */
double zt_servo_model_delay(double ms_units, double q_units, double dphi_units)
{
    double raw = (ms_units - q_units + dphi_units) / 2.0;
    if (!servo.delay_valid)
        servo.delay = raw;
    else
        servo.delay += (raw - servo.delay) / ldexp(1.0, servo.delay_filt);
    servo.delay_valid = 1;
    return servo.delay;
}

/* ----------------------------------------------------------------------------
 * Closed loop
 *
 * The offset of the ToD from a grandmaster that runs at gm_ppm against the
 * core clock, advanced cycle by cycle with the model's own ADJ and SLEW. The
 * testbench advances it between Syncs and updates the loop at each Sync.
 * ---------------------------------------------------------------------------- */

static double loop_offset_ns;
static double loop_ppm;

void zt_servo_loop_start(double offset_ns, double gm_ppm)
{
    loop_offset_ns = offset_ns;
    loop_ppm       = gm_ppm;
}

double zt_servo_loop_theta(void)
{
    return loop_offset_ns * 65536.0;
}

void zt_servo_loop_advance(double cycles)
{
    double tod_extra = ldexp(servo.adj + servo.slew, -32);
    loop_offset_ns += cycles * (tod_extra - 16.0 * loop_ppm * 1.0e-6);
}

void zt_servo_loop_step_rate(double gm_ppm)
{
    loop_ppm = gm_ppm;
}

/* ----------------------------------------------------------------------------
 * Peer delay filter
 * ---------------------------------------------------------------------------- */

double zt_pdly_filter(int first, double mld_units, double delay_units, int shift)
{
    if (first)
        return delay_units;
    return mld_units + floor((delay_units - mld_units) / ldexp(1.0, shift));
}

/* ----------------------------------------------------------------------------
 * Capture of the switch's own PTP frames
 * ---------------------------------------------------------------------------- */

void zt_local_pcap(const unsigned char *frame, int len, long long time_ps, int port,
                   int msg_type, int sequence_id, int corrected, long long expected,
                   long long seen, int fcs)
{
    int handle = zt_ptp_pcap_handle();
    if (handle >= 0)
        zt_pcap_write(handle, frame, len, time_ps, port, msg_type, sequence_id,
                      corrected ? ZT_PTP_ACT_CORRECT : ZT_PTP_ACT_GENERAL, expected, seen, fcs, 0);
}
