// =============================================================================
// ts_model.c : reference model of the two-step table
// =============================================================================

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SETS 64
#define WAYS 4

typedef struct {
  int valid;
  int is_dreq;
  int domain;
  uint32_t port_id_hi;
  uint64_t port_id_lo;
  int seq;
  int port;
  uint64_t value;
  int epoch;
} entry_t;

static entry_t table[SETS][WAYS];
static int last_set;
static int last_way;

// -----------------------------------------------------------------------------
// Hash
// -----------------------------------------------------------------------------

// Bit i of the source S = {1'b0, IS_DREQ, DOMAIN, PORT_ID}
static int source_bit(int is_dreq, int domain, uint32_t id_hi, uint64_t id_lo, int i) {
  if (i < 64) {
    return (int)((id_lo >> i) & 1);
  }
  i -= 64;
  if (i < 16) {
    return (id_hi >> i) & 1;
  }
  i -= 16;
  if (i < 8) {
    return (domain >> i) & 1;
  }
  i -= 8;
  if (i < 1) {
    return is_dreq & 1;
  }
  return 0;
}

// SET = {SEQ_ID[2:0], PORT[2:0]} ^ H, H the fold of S into 6 bits
int ts_set_of(int is_dreq, int domain, int id_hi, long long id_lo, int seq, int port) {
  int h = ((seq & 7) << 3) | (port & 7);
  for (int i = 0; i < 90; i++) {
    h ^= source_bit(is_dreq, domain, (uint32_t)id_hi & 0xFFFF, (uint64_t)id_lo, i) << (i % 6);
  }
  return h;
}

// PORT_ID[63:0] with bits 5:0 chosen to move a key into the given set. Those
// bits form the first slice of S, so they move the set bit for bit.
long long ts_id_for_set(int is_dreq, int domain, int id_hi, long long id_lo, int seq, int port,
                        int set) {
  uint64_t base = (uint64_t)id_lo & ~(uint64_t)0x3F;
  int h = ts_set_of(is_dreq, domain, id_hi, (long long)base, seq, port);
  return (long long)(base | (uint64_t)((h ^ set) & 0x3F));
}

// -----------------------------------------------------------------------------
// Operations
// -----------------------------------------------------------------------------

static int same(const entry_t *e, int is_dreq, int domain, int id_hi, long long id_lo, int seq,
                int port) {
  return e->valid && e->is_dreq == is_dreq && e->domain == domain &&
         e->port_id_hi == ((uint32_t)id_hi & 0xFFFF) && e->port_id_lo == (uint64_t)id_lo &&
         e->seq == seq && e->port == port;
}

void ts_reset(void) {
  memset(table, 0, sizeof(table));
}

// Returns the way written, or -1 when the set is full. A way removed by the
// operation granted one cycle earlier (skip_set, skip_way) is not yet free.
int ts_insert(int is_dreq, int domain, int id_hi, long long id_lo, int seq, int port,
              long long value, int epoch, int skip_set, int skip_way) {
  int set = ts_set_of(is_dreq, domain, id_hi, id_lo, seq, port);
  for (int w = 0; w < WAYS; w++) {
    entry_t *e = &table[set][w];
    if (!e->valid && !(set == skip_set && w == skip_way)) {
      e->valid = 1;
      e->is_dreq = is_dreq;
      e->domain = domain;
      e->port_id_hi = (uint32_t)id_hi & 0xFFFF;
      e->port_id_lo = (uint64_t)id_lo;
      e->seq = seq;
      e->port = port;
      e->value = (uint64_t)value;
      e->epoch = epoch & 0xFF;
      return w;
    }
  }
  return -1;
}

// Returns 1 on a hit and removes the entry
int ts_lookup(int is_dreq, int domain, int id_hi, long long id_lo, int seq, int port,
              long long *value) {
  int set = ts_set_of(is_dreq, domain, id_hi, id_lo, seq, port);
  for (int w = 0; w < WAYS; w++) {
    entry_t *e = &table[set][w];
    if (same(e, is_dreq, domain, id_hi, id_lo, seq, port)) {
      *value = (long long)e->value;
      e->valid = 0;
      last_set = set;
      last_way = w;
      return 1;
    }
  }
  return 0;
}

// Indirect read of one way, fields packed as the TS window returns them
int ts_read(int set, int way, int clear, int now_epoch, int *entry, int *seq, int *id0, int *id1,
            int *id2, long long *value) {
  entry_t *e = &table[set & 63][way & 3];
  *entry = e->valid | (e->is_dreq << 1) | (e->port << 4) | (e->domain << 8) |
           (((now_epoch - e->epoch) & 0xFF) << 16);
  *seq = e->seq;
  *id0 = (int)(uint32_t)e->port_id_lo;
  *id1 = (int)(uint32_t)(e->port_id_lo >> 32);
  *id2 = (int)e->port_id_hi;
  *value = (long long)e->value;
  if (clear && e->valid) {
    e->valid = 0;
    last_set = set & 63;
    last_way = way & 3;
    return 1;
  }
  return 0;
}

// Set and way of the last removal
int ts_last_set(void) {
  return last_set;
}

int ts_last_way(void) {
  return last_way;
}

int ts_occupancy(void) {
  int n = 0;
  for (int s = 0; s < SETS; s++) {
    for (int w = 0; w < WAYS; w++) {
      n += table[s][w].valid;
    }
  }
  return n;
}

// Removes every entry, as aging does once all have passed the limit
int ts_age_all(void) {
  int n = ts_occupancy();
  memset(table, 0, sizeof(table));
  return n;
}

#ifdef __cplusplus
}
#endif
