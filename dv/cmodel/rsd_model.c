#include "rsd_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// AXI CONSTANTS
#define BUS_BYTES 128
#define BOUNDARY_4K 4096u
#define BURST_FIXED 0
#define BURST_INCR 1
#define BURST_WRAP 2
#define RESP_OKAY 0
#define RESP_DECERR 3
#define NUM_IDS 256
#define NEVER UINT64_MAX

// GROWABLE FIFO OF INDICES
typedef struct {
  uint64_t *item;
  size_t head;
  size_t tail;
  size_t capacity;
} fifo_t;

static void fifo_push(fifo_t *f, uint64_t v) {
  if (f->tail == f->capacity) {
    if (f->head > 0) {
      memmove(f->item, f->item + f->head, (f->tail - f->head) * sizeof(uint64_t));
      f->tail -= f->head;
      f->head = 0;
    }
    if (f->tail == f->capacity) {
      f->capacity = f->capacity ? 2 * f->capacity : 16;
      f->item = (uint64_t *)realloc(f->item, f->capacity * sizeof(uint64_t));
    }
  }
  f->item[f->tail++] = v;
}

static int fifo_empty(const fifo_t *f) { return f->head == f->tail; }
static size_t fifo_size(const fifo_t *f) { return f->tail - f->head; }
static uint64_t fifo_front(const fifo_t *f) { return f->item[f->head]; }
static void fifo_pop(fifo_t *f) {
  f->head++;
  if (f->head == f->tail) f->head = f->tail = 0;
}
static void fifo_clear(fifo_t *f) { f->head = f->tail = 0; }

// TRANSACTIONS
typedef struct {
  uint32_t addr;
  int id;
  int len;
  int size;
  int burst;
  int decerr;
  int beats;        // W beats applied
  int dead;         // lost in a reset
  uint64_t aw_cycle;
  uint64_t wlast_cycle;
  uint64_t b_cycle;
} write_t;

typedef struct {
  uint32_t addr;
  int id;
  int len;
  int size;
  int burst;
  int decerr;
  int beat;
  int done;
  uint64_t ar_cycle;
} read_t;

typedef struct {
  uint8_t data[BUS_BYTES];
  uint8_t strb[BUS_BYTES];
  int last;
  uint64_t cycle;
} wbeat_t;

// BYTE HISTORY
// Each touched byte keeps the values it could hold before its listed writes
// (a set, because a reset leaves any unsettled write possibly applied) and
// the writes to it in AW order.
typedef struct {
  uint64_t cycle;  // W beat that carried the byte
  uint32_t seq;
  uint8_t value;
} hist_t;

typedef struct {
  uint32_t base[8];  // bit set of 256 values
  hist_t *hist;
  uint32_t count;
  uint32_t capacity;
} byte_t;

static struct {
  int num_banks;
  int row_bits;
  int zero_fill;
  int open_chunk_id;  // ID whose chunk is part sent, or -1
  uint64_t settle;
  uint32_t mask[5];  // pc, bg0, bg1, ba0, ba1

  write_t *writes;
  size_t num_writes;
  size_t cap_writes;
  read_t *reads;
  size_t num_reads;
  size_t cap_reads;

  fifo_t b_order[NUM_IDS];  // writes awaiting B, per ID
  fifo_t r_order[NUM_IDS];  // reads awaiting R, per ID
  fifo_t w_order;           // writes awaiting W beats
  fifo_t ar_age;            // outstanding reads in AR order
  wbeat_t *early;           // W beats ahead of their AW
  size_t num_early;
  size_t cap_early;

  uint32_t *keys;  // open hash of byte address to record
  uint32_t *slot;
  size_t table_size;
  size_t table_used;
  byte_t *bytes;
  size_t num_bytes;
  size_t cap_bytes;

  long long checked;
  long long free_order;
  char message[1024];
} m;

static const char *ok(void) { return ""; }

static const char *error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(m.message, sizeof(m.message), format, args);
  va_end(args);
  return m.message;
}

// ADDRESS MAP
static int parity(uint32_t v) { return __builtin_parity(v); }

static void decode(uint32_t a, int *pc, int *sid, int *bg, int *ba, int *row, int *col, int *byte) {
  uint32_t row_mask = (1u << m.row_bits) - 1u;
  uint32_t r = (a >> 15) & 0x7fffu & row_mask;
  *byte = a & 31u;
  *col = (int)((((a >> 10) & 7u) << 2) | ((a >> 5) & 3u));
  *pc = (int)(((a >> 7) & 1u) ^ parity(r & m.mask[0]));
  *bg = (int)(((a >> 8) & 3u) ^ (parity(r & m.mask[1]) | (parity(r & m.mask[2]) << 1)));
  *ba = (int)(((a >> 13) & 3u) ^ (parity(r & m.mask[3]) | (parity(r & m.mask[4]) << 1)));
  *row = (int)r;
  *sid = (int)((a >> 30) & 3u);
}

static int unmapped(uint32_t a) { return (int)((a >> 30) & 3u) >= m.num_banks / 16; }

int rsd_model_pattern_byte(int pc, int sid, int bg, int ba, int row, int col, int byte) {
  uint32_t bank = (uint32_t)((((sid * 4 + bg) * 4 + ba) * 2) + pc);
  uint32_t x = (uint32_t)row * 0x9e3779b1u;
  x ^= bank * 0x85ebca77u;
  x ^= (uint32_t)(col * 32 + byte) * 0xc2b2ae3du;
  x ^= x >> 15;
  x *= 0x2c1b3c6du;
  x ^= x >> 12;
  return (int)(x & 0xffu);
}

int rsd_model_initial_byte(int addr) {
  int pc, sid, bg, ba, row, col, byte;
  if (m.zero_fill) return 0;
  decode((uint32_t)addr, &pc, &sid, &bg, &ba, &row, &col, &byte);
  return rsd_model_pattern_byte(pc, sid, bg, ba, row, col, byte);
}

// BURST GEOMETRY
static uint32_t beat_address(uint32_t addr, int len, int size, int burst, int k) {
  uint32_t n = 1u << size;
  uint32_t aligned = addr & ~(n - 1u);
  if (burst == BURST_FIXED) return addr;
  if (burst == BURST_INCR) return k == 0 ? addr : aligned + (uint32_t)k * n;
  uint32_t total = n * (uint32_t)(len + 1);
  uint32_t lower = addr & ~(total - 1u);
  return lower + ((addr - lower + (uint32_t)k * n) & (total - 1u));
}

// First and last byte address of beat k.
static void beat_bytes(uint32_t addr, int len, int size, int burst, int k, uint32_t *first, uint32_t *last) {
  uint32_t n = 1u << size;
  uint32_t a = beat_address(addr, len, size, burst, k);
  *first = a;
  *last = (a & ~(n - 1u)) + n - 1u;
}

static const char *check_burst(const char *channel, uint32_t addr, int len, int size, int burst) {
  uint32_t n = 1u << size;
  if (size > 7 || len > 255 || burst > BURST_WRAP)
    return error("%s illegal size %d len %d burst %d", channel, size, len, burst);
  if (burst == BURST_WRAP) {
    if (!(len == 1 || len == 3 || len == 7 || len == 15))
      return error("%s WRAP with len %d", channel, len);
    if (addr & (n - 1u)) return error("%s WRAP at unaligned address %08x", channel, addr);
  } else if (burst == BURST_FIXED) {
    if (len > 15) return error("%s FIXED with len %d", channel, len);
  } else {
    uint32_t end = (addr & ~(n - 1u)) + (uint32_t)(len + 1) * n - 1u;
    if ((addr / BOUNDARY_4K) != (end / BOUNDARY_4K))
      return error("%s INCR at %08x len %d size %d crosses 4 KB", channel, addr, len, size);
  }
  return ok();
}

// BYTE RECORDS
static size_t hash(uint32_t a) { return (size_t)((a * 0x9e3779b1u) >> 7); }

static void table_grow(void) {
  size_t old_size = m.table_size;
  uint32_t *old_keys = m.keys;
  uint32_t *old_slot = m.slot;
  m.table_size = old_size ? 2 * old_size : (1u << 16);
  m.keys = (uint32_t *)malloc(m.table_size * sizeof(uint32_t));
  m.slot = (uint32_t *)malloc(m.table_size * sizeof(uint32_t));
  for (size_t i = 0; i < m.table_size; i++) m.slot[i] = UINT32_MAX;
  for (size_t i = 0; i < old_size; i++) {
    if (old_slot[i] == UINT32_MAX) continue;
    size_t j = hash(old_keys[i]) & (m.table_size - 1);
    while (m.slot[j] != UINT32_MAX) j = (j + 1) & (m.table_size - 1);
    m.keys[j] = old_keys[i];
    m.slot[j] = old_slot[i];
  }
  free(old_keys);
  free(old_slot);
}

static byte_t *byte_find(uint32_t a) {
  if (!m.table_size) return NULL;
  size_t j = hash(a) & (m.table_size - 1);
  while (m.slot[j] != UINT32_MAX) {
    if (m.keys[j] == a) return &m.bytes[m.slot[j]];
    j = (j + 1) & (m.table_size - 1);
  }
  return NULL;
}

static void set_only(uint32_t *set, uint8_t v) {
  memset(set, 0, 8 * sizeof(uint32_t));
  set[v >> 5] |= 1u << (v & 31);
}

static void set_add(uint32_t *set, uint8_t v) { set[v >> 5] |= 1u << (v & 31); }
static int set_has(const uint32_t *set, uint8_t v) { return (set[v >> 5] >> (v & 31)) & 1u; }

static byte_t *byte_get(uint32_t a) {
  byte_t *b = byte_find(a);
  if (b) return b;
  if (2 * (m.table_used + 1) > m.table_size) table_grow();
  if (m.num_bytes == m.cap_bytes) {
    m.cap_bytes = m.cap_bytes ? 2 * m.cap_bytes : 4096;
    m.bytes = (byte_t *)realloc(m.bytes, m.cap_bytes * sizeof(byte_t));
  }
  size_t j = hash(a) & (m.table_size - 1);
  while (m.slot[j] != UINT32_MAX) j = (j + 1) & (m.table_size - 1);
  m.keys[j] = a;
  m.slot[j] = (uint32_t)m.num_bytes;
  m.table_used++;
  b = &m.bytes[m.num_bytes++];
  memset(b, 0, sizeof(*b));
  set_only(b->base, (uint8_t)rsd_model_initial_byte((int)a));
  return b;
}

static uint64_t oldest_read_ar(uint64_t now) {
  while (!fifo_empty(&m.ar_age) && m.reads[fifo_front(&m.ar_age)].done) fifo_pop(&m.ar_age);
  if (fifo_empty(&m.ar_age)) return now;
  return m.reads[fifo_front(&m.ar_age)].ar_cycle;
}

// A write can be dropped from the history once its B came before every
// outstanding and future AR and it has had time to reach the DRAM, because
// only then does a reset leave it in place for sure.
static void byte_prune(byte_t *b, uint64_t now) {
  uint64_t horizon = oldest_read_ar(now);
  int newest = -1;
  for (int i = (int)b->count - 1; i >= 0; i--) {
    const write_t *w = &m.writes[b->hist[i].seq];
    if (w->b_cycle < horizon && w->b_cycle + m.settle < now) {
      newest = i;
      break;
    }
  }
  if (newest < 0) return;
  set_only(b->base, b->hist[newest].value);
  uint32_t keep = b->count - (uint32_t)newest - 1u;
  memmove(b->hist, b->hist + newest + 1, keep * sizeof(hist_t));
  b->count = keep;
}

static void byte_write(uint32_t a, uint32_t seq, uint8_t v, uint64_t now) {
  byte_t *b = byte_get(a);
  if (b->count && b->hist[b->count - 1].seq == seq) {
    b->hist[b->count - 1].value = v;
    b->hist[b->count - 1].cycle = now;
    return;
  }
  byte_prune(b, now);
  if (b->count == b->capacity) {
    b->capacity = b->capacity ? 2 * b->capacity : 4;
    b->hist = (hist_t *)realloc(b->hist, b->capacity * sizeof(hist_t));
  }
  b->hist[b->count].cycle = now;
  b->hist[b->count].seq = seq;
  b->hist[b->count].value = v;
  b->count++;
}

// Values a read may return for byte a: the newest write whose B came before
// the AR, or the value before it, up to any newer write whose beat carrying
// the byte came before this R beat. A FIXED burst is one chunk and only its
// last value can be seen, once its last beat is in.
static int byte_accepts(uint32_t a, uint64_t ar, uint64_t now, uint8_t v, char *expect, size_t expect_size) {
  byte_t *b = byte_find(a);
  if (!b) {
    uint8_t initial = (uint8_t)rsd_model_initial_byte((int)a);
    snprintf(expect, expect_size, "%02x (initial)", initial);
    return v == initial;
  }
  int lower = -1;
  for (int i = (int)b->count - 1; i >= 0; i--) {
    if (m.writes[b->hist[i].seq].b_cycle < ar) {
      lower = i;
      break;
    }
  }
  int choices = 0;
  int found = 0;
  size_t used = 0;
  expect[0] = 0;
  if (lower < 0) {
    for (int x = 0; x < 256; x++) {
      if (!set_has(b->base, (uint8_t)x)) continue;
      choices++;
      if (x == v) found = 1;
      if (used + 8 < expect_size) used += (size_t)snprintf(expect + used, expect_size - used, "%02x ", x);
    }
  }
  for (int i = lower < 0 ? 0 : lower; i < (int)b->count; i++) {
    const write_t *w = &m.writes[b->hist[i].seq];
    uint64_t arrived = w->burst == BURST_FIXED ? w->wlast_cycle : b->hist[i].cycle;
    if (i != lower && !(arrived < now && w->aw_cycle < now)) continue;
    choices++;
    if (b->hist[i].value == v) found = 1;
    if (used + 16 < expect_size)
      used += (size_t)snprintf(expect + used, expect_size - used, "%02x(w%u) ", b->hist[i].value, b->hist[i].seq);
  }
  if (choices > 1) m.free_order++;
  if (found && lower < 0 && choices > 1) {
    int from_write = 0;
    for (int i = 0; i < (int)b->count; i++)
      if (b->hist[i].value == v) from_write = 1;
    if (!from_write) set_only(b->base, v);
  }
  return found;
}

// SETUP
void rsd_model_init(int num_banks, int row_bits, int settle_cycles, int zero_fill) {
  m.num_banks = num_banks;
  m.zero_fill = zero_fill;
  m.open_chunk_id = -1;
  m.row_bits = row_bits;
  m.settle = (uint64_t)settle_cycles;
  m.mask[0] = 0x0421;
  m.mask[1] = 0x0842;
  m.mask[2] = 0x1084;
  m.mask[3] = 0x2108;
  m.mask[4] = 0x4210;
}

void rsd_model_set_masks(int mask_pc, int mask_bg0, int mask_bg1, int mask_ba0, int mask_ba1) {
  m.mask[0] = (uint32_t)mask_pc;
  m.mask[1] = (uint32_t)mask_bg0;
  m.mask[2] = (uint32_t)mask_bg1;
  m.mask[3] = (uint32_t)mask_ba0;
  m.mask[4] = (uint32_t)mask_ba1;
}

// Requests in flight are lost. Each byte may hold any value from its newest
// settled write on, and the first read after the reset pins it down.
void rsd_model_reset(long long cycle) {
  uint64_t now = (uint64_t)cycle;
  for (size_t i = 0; i < m.num_bytes; i++) {
    byte_t *b = &m.bytes[i];
    int newest = -1;
    for (int k = (int)b->count - 1; k >= 0; k--) {
      const write_t *w = &m.writes[b->hist[k].seq];
      if (w->b_cycle != NEVER && w->b_cycle + m.settle < now) {
        newest = k;
        break;
      }
    }
    if (newest >= 0) set_only(b->base, b->hist[newest].value);
    for (int k = newest + 1; k < (int)b->count; k++) set_add(b->base, b->hist[k].value);
    b->count = 0;
  }
  for (size_t i = 0; i < m.num_writes; i++)
    if (m.writes[i].b_cycle == NEVER) m.writes[i].dead = 1;
  for (int id = 0; id < NUM_IDS; id++) {
    fifo_clear(&m.b_order[id]);
    fifo_clear(&m.r_order[id]);
  }
  for (size_t i = 0; i < m.num_reads; i++) m.reads[i].done = 1;
  fifo_clear(&m.w_order);
  fifo_clear(&m.ar_age);
  m.num_early = 0;
  m.open_chunk_id = -1;
}

// WRITES
static const char *apply_beat(const wbeat_t *beat) {
  uint64_t seq = fifo_front(&m.w_order);
  write_t *w = &m.writes[seq];
  int k = w->beats;
  const char *result = ok();
  if (beat->last != (k == w->len))
    result = error("WLAST %d on beat %d of write w%llu (len %d)", beat->last, k, (unsigned long long)seq, w->len);
  uint32_t first, last;
  beat_bytes(w->addr, w->len, w->size, w->burst, k, &first, &last);
  for (uint32_t lane = 0; lane < BUS_BYTES; lane++) {
    uint32_t a = (first & ~(uint32_t)(BUS_BYTES - 1)) + lane;
    if (!beat->strb[lane]) continue;
    if (a < first || a > last) {
      if (!*result) result = error("write w%llu beat %d strobes lane %u outside the beat", (unsigned long long)seq, k, lane);
      continue;
    }
    if (!w->decerr) byte_write(a, (uint32_t)seq, beat->data[lane], beat->cycle);
  }
  w->beats++;
  if (k == w->len || beat->last) {
    w->wlast_cycle = beat->cycle;
    fifo_pop(&m.w_order);
  }
  return result;
}

static void unpack(const svBitVecVal *data, const svBitVecVal *strb, wbeat_t *beat) {
  for (int i = 0; i < BUS_BYTES; i++) {
    beat->data[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    beat->strb[i] = strb ? (uint8_t)((strb[i / 32] >> (i % 32)) & 1u) : 0;
  }
}

const char *rsd_model_aw(int id, int addr, int len, int size, int burst, long long cycle) {
  const char *result = check_burst("AW", (uint32_t)addr, len, size, burst);
  if (m.num_writes == m.cap_writes) {
    m.cap_writes = m.cap_writes ? 2 * m.cap_writes : 4096;
    m.writes = (write_t *)realloc(m.writes, m.cap_writes * sizeof(write_t));
  }
  write_t *w = &m.writes[m.num_writes];
  memset(w, 0, sizeof(*w));
  w->addr = (uint32_t)addr;
  w->id = id & (NUM_IDS - 1);
  w->len = len;
  w->size = size;
  w->burst = burst;
  w->decerr = unmapped((uint32_t)addr);
  w->aw_cycle = (uint64_t)cycle;
  w->wlast_cycle = NEVER;
  w->b_cycle = NEVER;
  fifo_push(&m.b_order[w->id], m.num_writes);
  fifo_push(&m.w_order, m.num_writes);
  m.num_writes++;

  size_t taken = 0;
  while (taken < m.num_early && !fifo_empty(&m.w_order)) {
    const char *beat_result = apply_beat(&m.early[taken++]);
    if (!*result && *beat_result) result = beat_result;
  }
  memmove(m.early, m.early + taken, (m.num_early - taken) * sizeof(wbeat_t));
  m.num_early -= taken;
  return result;
}

const char *rsd_model_w(const svBitVecVal *data, const svBitVecVal *strb, int last, long long cycle) {
  wbeat_t beat;
  unpack(data, strb, &beat);
  beat.last = last;
  beat.cycle = (uint64_t)cycle;
  if (fifo_empty(&m.w_order)) {
    if (m.num_early == m.cap_early) {
      m.cap_early = m.cap_early ? 2 * m.cap_early : 256;
      m.early = (wbeat_t *)realloc(m.early, m.cap_early * sizeof(wbeat_t));
    }
    m.early[m.num_early++] = beat;
    return ok();
  }
  return apply_beat(&beat);
}

const char *rsd_model_b(int id, int resp, long long cycle) {
  fifo_t *f = &m.b_order[id & (NUM_IDS - 1)];
  if (fifo_empty(f)) return error("B for ID %d with no write outstanding", id);
  uint64_t seq = fifo_front(f);
  fifo_pop(f);
  write_t *w = &m.writes[seq];
  w->b_cycle = (uint64_t)cycle;
  if (!(w->wlast_cycle < (uint64_t)cycle))
    return error("B for ID %d write w%llu at %08x before its last W beat", id, (unsigned long long)seq, w->addr);
  int expect = w->decerr ? RESP_DECERR : RESP_OKAY;
  if (resp != expect)
    return error("B for ID %d write w%llu at %08x: resp %d, expected %d", id, (unsigned long long)seq, w->addr, resp,
                 expect);
  return ok();
}

// READS
const char *rsd_model_ar(int id, int addr, int len, int size, int burst, long long cycle) {
  const char *result = check_burst("AR", (uint32_t)addr, len, size, burst);
  if (m.num_reads == m.cap_reads) {
    m.cap_reads = m.cap_reads ? 2 * m.cap_reads : 4096;
    m.reads = (read_t *)realloc(m.reads, m.cap_reads * sizeof(read_t));
  }
  read_t *r = &m.reads[m.num_reads];
  memset(r, 0, sizeof(*r));
  r->addr = (uint32_t)addr;
  r->id = id & (NUM_IDS - 1);
  r->len = len;
  r->size = size;
  r->burst = burst;
  r->decerr = unmapped((uint32_t)addr);
  r->ar_cycle = (uint64_t)cycle;
  fifo_push(&m.r_order[r->id], m.num_reads);
  fifo_push(&m.ar_age, m.num_reads);
  m.num_reads++;
  return result;
}

const char *rsd_model_r(int id, const svBitVecVal *data, int resp, int last, long long cycle) {
  fifo_t *f = &m.r_order[id & (NUM_IDS - 1)];
  if (fifo_empty(f)) return error("R beat for ID %d with no read outstanding", id);
  uint64_t seq = fifo_front(f);
  read_t *r = &m.reads[seq];
  int k = r->beat;
  const char *result = ok();
  if (m.open_chunk_id >= 0 && m.open_chunk_id != (id & (NUM_IDS - 1)))
    result = error("R beat of ID %d inside a chunk of ID %d", id, m.open_chunk_id);
  m.open_chunk_id = -1;
  if (k < r->len && (beat_address(r->addr, r->len, r->size, r->burst, k) >> 7) ==
                        (beat_address(r->addr, r->len, r->size, r->burst, k + 1) >> 7))
    m.open_chunk_id = id & (NUM_IDS - 1);
  int expect_resp = r->decerr ? RESP_DECERR : RESP_OKAY;
  if (!*result && resp != expect_resp)
    result = error("R ID %d read r%llu at %08x beat %d: resp %d, expected %d", id, (unsigned long long)seq, r->addr, k,
                   resp, expect_resp);
  if (!*result && last != (k == r->len))
    result = error("R ID %d read r%llu at %08x beat %d of len %d: RLAST %d", id, (unsigned long long)seq, r->addr, k,
                   r->len, last);
  if (!r->decerr && !*result) {
    wbeat_t beat;
    unpack(data, NULL, &beat);
    uint32_t first, final;
    beat_bytes(r->addr, r->len, r->size, r->burst, k, &first, &final);
    char expect[256];
    for (uint32_t a = first; a <= final; a++) {
      uint8_t v = beat.data[a & (BUS_BYTES - 1)];
      m.checked++;
      if (!byte_accepts(a, r->ar_cycle, (uint64_t)cycle, v, expect, sizeof(expect))) {
        result = error("R ID %d read r%llu (AR at %llu) beat %d byte %08x: got %02x, expected %s", id,
                       (unsigned long long)seq, (unsigned long long)r->ar_cycle, k, a, v, expect);
        break;
      }
    }
  }
  r->beat++;
  if (k >= r->len) {
    r->done = 1;
    fifo_pop(f);
  }
  return result;
}

// QUERIES
int rsd_model_reads_outstanding(void) {
  int n = 0;
  for (int id = 0; id < NUM_IDS; id++) n += (int)fifo_size(&m.r_order[id]);
  return n;
}

int rsd_model_writes_outstanding(void) {
  int n = 0;
  for (int id = 0; id < NUM_IDS; id++) n += (int)fifo_size(&m.b_order[id]);
  return n;
}

const char *rsd_model_final(void) {
  int reads = rsd_model_reads_outstanding();
  int writes = rsd_model_writes_outstanding();
  if (reads || writes || m.num_early)
    return error("%d reads and %d writes still outstanding, %zu W beats without AW", reads, writes, m.num_early);
  return ok();
}

long long rsd_model_checked_bytes(void) { return m.checked; }
long long rsd_model_free_order_bytes(void) { return m.free_order; }
