/* ============================================================================
 * zt_model.h : frame path reference model interface
 * ============================================================================ */

#ifndef ZT_MODEL_H
#define ZT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Sizes and codes
 * ---------------------------------------------------------------------------- */

#define ZT_MODEL_PORTS        9
#define ZT_MODEL_HOST         8
#define ZT_MODEL_MAX_BYTES    4096

#define ZT_ERR_NONE           0
#define ZT_ERR_PHY            1
#define ZT_ERR_RESET          2
#define ZT_ERR_FCS            3
#define ZT_ERR_RUNT           4
#define ZT_ERR_JABBER         5

#define ZT_HINT_IDLE_EGRESS   0x1   /* egress ports idle, cut-through must start */
#define ZT_HINT_CORE_WINDOW   0x2   /* SFD close to INIT_DONE, delivery optional */
#define ZT_HINT_NO_DELIVERY   0x4   /* SFD before INIT_DONE, frame must be ignored */

#define ZT_CHECK_UNHANDLED   (-1)
#define ZT_CHECK_PASS         0
#define ZT_CHECK_MISMATCH     1
#define ZT_CHECK_OTHER        2

/* ----------------------------------------------------------------------------
 * Ingress frame record
 * ---------------------------------------------------------------------------- */

typedef struct {
    int      id;
    int      in_port;
    int      len;
    uint8_t *data;          /* bytes as they reach the buffer, FCS included */
    int64_t  sfd_fs;        /* ingress SFD on the wire */
    int64_t  end_fs;        /* last byte received */
    int      err_kind;
    int      err_pos;       /* frame byte at which the error is known */
    int      tc;
    int      must;          /* egress ports that must carry a copy */
    int      may;           /* egress ports that may carry a copy */
    int      drop;
    int      bad_fcs;       /* every copy must carry an inverted FCS */
    int      reason[ZT_MODEL_PORTS];
    int      is_ptp;
    int      ptp_offset;
    int      ptp_msg;
    int      vlan;
    uint32_t host_user;     /* host transmit sideband, port 8 only */
    void    *ptp_state;
} zt_model_frame_t;

/* ----------------------------------------------------------------------------
 * Transparent clock hook, provided by zt_model_ptp.c
 * ---------------------------------------------------------------------------- */

void zt_model_ptp_reset(int64_t time_fs);
void zt_model_ptp_reg_write(uint32_t addr, uint32_t data, uint32_t strb, int64_t time_fs);
void zt_model_ptp_ingress(zt_model_frame_t *f);
int  zt_model_ptp_check(const zt_model_frame_t *f, int port, const uint8_t *obs, int len,
                        int64_t sfd_fs, int tx_er, char *msg, int msg_len);

/* ----------------------------------------------------------------------------
 * Base model queries for the hook
 * ---------------------------------------------------------------------------- */

uint32_t zt_model_reg_value(uint32_t addr);
uint32_t zt_model_crc32_c(const uint8_t *data, int len);

/* ----------------------------------------------------------------------------
 * DPI functions
 * ---------------------------------------------------------------------------- */

void        zt_model_reset(long long time_fs);
void        zt_model_apb_write(int addr, int data, int strb, long long time_fs);
int         zt_model_reg_expect(int addr, int *value, int *mask);
int         zt_model_reg_listed(int addr);
int         zt_model_ingress(int port, const unsigned char *data, int len, long long sfd_fs, long long end_fs,
                             int err_kind, int err_pos, int hints);
int         zt_model_host_ingress(const unsigned char *data, int len, int tuser, long long time_fs);
void        zt_model_dest(int id, int *must, int *may, int *tc, int *flags);
void        zt_model_info(int id, int *in_port, long long *decision_fs);
int         zt_model_check(int id, int port, const unsigned char *obs, int len, long long sfd_fs, int tx_er,
                           int host_info);
const char *zt_model_message(void);
void        zt_model_counter(int port, int idx, int *lo, int *hi);
void        zt_model_sync(long long time_fs);
int         zt_model_crc32(const unsigned char *data, int len);
void        zt_model_set_lossy(int port, int class_mask);
void        zt_model_fdb_expect(int mac_hi, int mac_lo, int vid, long long time_fs, int *state, int *mask);
int         zt_model_fdb_set(int mac_hi, int mac_lo, int vid);

#ifdef __cplusplus
}
#endif

#endif
