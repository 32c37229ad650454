// =============================================================================
// corr_model.c : reference for one-step frame edits, checksums and FCS
// =============================================================================

#include <stdint.h>
#include <stdio.h>
#include <string.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ENC_L2   0
#define ENC_IPV4 1
#define ENC_IPV6 2

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

static uint8_t *bytes_of(const svOpenArrayHandle h) {
  return (uint8_t *)svGetArrayPtr(h);
}

static uint32_t ones_sum(const uint8_t *p, int n, uint32_t sum) {
  for (int i = 0; i + 1 < n; i += 2) {
    sum += ((uint32_t)p[i] << 8) | p[i + 1];
  }
  if (n & 1) {
    sum += (uint32_t)p[n - 1] << 8;
  }
  while (sum >> 16) {
    sum = (sum & 0xFFFF) + (sum >> 16);
  }
  return sum;
}

// UDP over IPv6 sum over pseudo header and segment, l3 = IPv6 header offset
static uint32_t udp6_sum(const uint8_t *f, int l3) {
  int udp = l3 + 40;
  int ulen = (f[udp + 4] << 8) | f[udp + 5];
  uint32_t sum = 0;
  uint8_t pseudo[8] = {0, 0, (uint8_t)(ulen >> 8), (uint8_t)ulen, 0, 0, 0, 17};
  sum = ones_sum(f + l3 + 8, 32, sum);
  sum = ones_sum(pseudo, 8, sum);
  sum = ones_sum(f + udp, ulen, sum);
  return sum;
}

static uint32_t udp4_sum(const uint8_t *f, int l3) {
  int udp = l3 + 20;
  int ulen = (f[udp + 4] << 8) | f[udp + 5];
  uint32_t sum = 0;
  uint8_t pseudo[4] = {0, 17, (uint8_t)(ulen >> 8), (uint8_t)ulen};
  sum = ones_sum(f + l3 + 12, 8, sum);
  sum = ones_sum(pseudo, 4, sum);
  sum = ones_sum(f + udp, ulen, sum);
  return sum;
}

static void put_fcs(uint8_t *f, int len, int bad) {
  uint32_t crc = (uint32_t)crc32(0L, f, (uInt)(len - 4));
  if (bad) {
    crc = ~crc;
  }
  for (int i = 0; i < 4; i++) {
    f[len - 4 + i] = (uint8_t)(crc >> (8 * i));
  }
}

// -----------------------------------------------------------------------------
// Frame completion: IP and UDP checksums and FCS of a stimulus frame
// -----------------------------------------------------------------------------

void model_finish(const svOpenArrayHandle frame, int len, int enc, int l3) {
  uint8_t *f = bytes_of(frame);
  if (enc == ENC_IPV4) {
    uint32_t s;
    f[l3 + 10] = 0;
    f[l3 + 11] = 0;
    s = ones_sum(f + l3, 20, 0);
    f[l3 + 10] = (uint8_t)(~s >> 8);
    f[l3 + 11] = (uint8_t)~s;
    f[l3 + 26] = 0;
    f[l3 + 27] = 0;
    s = udp4_sum(f, l3);
    s = (~s) & 0xFFFF;
    if (s == 0) {
      s = 0xFFFF;
    }
    f[l3 + 26] = (uint8_t)(s >> 8);
    f[l3 + 27] = (uint8_t)s;
  } else if (enc == ENC_IPV6) {
    uint32_t s;
    f[l3 + 46] = 0;
    f[l3 + 47] = 0;
    s = udp6_sum(f, l3);
    s = (~s) & 0xFFFF;
    if (s == 0) {
      s = 0xFFFF;
    }
    f[l3 + 46] = (uint8_t)(s >> 8);
    f[l3 + 47] = (uint8_t)s;
  }
  put_fcs(f, len, 0);
}

// -----------------------------------------------------------------------------
// Expected egress frame
// -----------------------------------------------------------------------------

// Residence in 2^-16 ns from two stamps whose seconds are known mod 4
static int64_t residence(int in_sec, int in_ns, int in_sub, int eg_sec, int eg_ns, int eg_sub) {
  int64_t in_t = (int64_t)in_ns * 65536 + in_sub;
  int64_t eg_t = (int64_t)eg_ns * 65536 + eg_sub;
  int64_t sec = ((eg_sec - in_sec) % 4 + 4) % 4;
  int64_t r = sec * 1000000000LL * 65536 + eg_t - in_t;
  if (r < 0) {
    r += 4LL * 1000000000LL * 65536;
  }
  return r;
}

static int64_t sext48(uint64_t x) {
  x &= 0xFFFFFFFFFFFFULL;
  return (x & 0x800000000000ULL) ? (int64_t)(x | 0xFFFF000000000000ULL) : (int64_t)x;
}

// A latency in ns times RR_EPS (2^-41) in 2^-16 ns, rounded down
long long model_phy_term(int lat, int eps) {
  int64_t prod = (int64_t)(lat & 0xFFFF) * (int64_t)eps;
  int64_t unit = (int64_t)1 << 25;
  return prod >= 0 ? prod / unit : -((-prod + unit - 1) / unit);
}

// Value the lane adds for an event message. The ingress RR_ACC already holds
// the receive PHY term, and the transmit term takes the RR_EPS of the commit.
long long model_add(int add_link, int link_delay, int in_sec, int in_ns, int in_sub,
                    long long in_rr, int eg_sec, int eg_ns, int eg_sub, long long eg_rr,
                    int tx_lat, int tx_eps) {
  int64_t add = residence(in_sec, in_ns, in_sub, eg_sec, eg_ns, eg_sub);
  add += sext48((uint64_t)eg_rr - (uint64_t)in_rr);
  add += model_phy_term(tx_lat, tx_eps);
  if (add_link) {
    add += (int64_t)(uint32_t)link_delay;
  }
  return add;
}

// Frame with add put into correctionField, checksums kept valid, FCS redone
int model_expect_value(const svOpenArrayHandle in, const svOpenArrayHandle out, int len, int enc,
                       int l3, int ptp_off, int msg_len, int corr, long long add, int bad) {
  const uint8_t *src = bytes_of(in);
  uint8_t *f = bytes_of(out);
  memcpy(f, src, (size_t)len);

  if (corr) {
    uint64_t old = 0;
    uint64_t val;
    for (int i = 0; i < 8; i++) {
      old = (old << 8) | f[ptp_off + 8 + i];
    }
    val = old + (uint64_t)add;
    for (int i = 0; i < 8; i++) {
      f[ptp_off + 8 + i] = (uint8_t)(val >> (56 - 8 * i));
    }
    if (enc == ENC_IPV4) {
      f[ptp_off - 2] = 0;
      f[ptp_off - 1] = 0;
    } else if (enc == ENC_IPV6) {
      int cp = ptp_off + msg_len;
      int rel = cp - (l3 + 40);
      uint32_t s;
      uint32_t x;
      f[cp] = 0;
      f[cp + 1] = 0;
      s = udp6_sum(f, l3);
      x = (~s) & 0xFFFF;
      if (rel & 1) {
        f[cp] = (uint8_t)x;
        f[cp + 1] = (uint8_t)(x >> 8);
      } else {
        f[cp] = (uint8_t)(x >> 8);
        f[cp + 1] = (uint8_t)x;
      }
    }
  }
  put_fcs(f, len, bad);
  return 0;
}

int model_expect(const svOpenArrayHandle in, const svOpenArrayHandle out, int len, int enc,
                 int l3, int ptp_off, int msg_len, int corr, int add_link, int link_delay,
                 int bad, int in_sec, int in_ns, int in_sub, long long in_rr, int eg_sec,
                 int eg_ns, int eg_sub, long long eg_rr, int tx_lat, int tx_eps) {
  long long add = model_add(add_link, link_delay, in_sec, in_ns, in_sub, in_rr, eg_sec, eg_ns,
                            eg_sub, eg_rr, tx_lat, tx_eps);
  return model_expect_value(in, out, len, enc, l3, ptp_off, msg_len, corr, add, bad);
}

// Frame cut to max_sdu bytes, the last four an inverted FCS
void model_truncate(const svOpenArrayHandle frame, int max_sdu) {
  put_fcs(bytes_of(frame), max_sdu, 1);
}

// -----------------------------------------------------------------------------
// Comparison
// -----------------------------------------------------------------------------

// Returns -1 on a match, else the first differing byte. The IPv6 compensation
// word may be either form of one's complement zero difference.
int model_compare(const svOpenArrayHandle exp, const svOpenArrayHandle got, int len, int comp_pos) {
  const uint8_t *e = bytes_of(exp);
  const uint8_t *g = bytes_of(got);
  for (int i = 0; i < len; i++) {
    if (e[i] != g[i]) {
      if (comp_pos >= 0 && (i == comp_pos || i == comp_pos + 1)) {
        int ew = (e[comp_pos] << 8) | e[comp_pos + 1];
        int gw = (g[comp_pos] << 8) | g[comp_pos + 1];
        if ((ew == 0 && gw == 0xFFFF) || (ew == 0xFFFF && gw == 0)) {
          continue;
        }
      }
      return i;
    }
  }
  return -1;
}

// Independent checks of a received frame: FCS good, and for IPv6 the UDP sum
int model_fcs_good(const svOpenArrayHandle frame, int len) {
  const uint8_t *f = bytes_of(frame);
  uint32_t crc = (uint32_t)crc32(0L, f, (uInt)(len - 4));
  uint32_t got = f[len - 4] | (f[len - 3] << 8) | (f[len - 2] << 16) | ((uint32_t)f[len - 1] << 24);
  return crc == got;
}

int model_udp6_good(const svOpenArrayHandle frame, int l3) {
  return udp6_sum(bytes_of(frame), l3) == 0xFFFF;
}

#ifdef __cplusplus
}
#endif
