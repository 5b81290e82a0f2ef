#include "rsd_age.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/rsd_hbmc_regs.h"

// CONSTANTS OF THE SPECIFICATION
#define NUM_PC 2
#define NUM_PORTS 4
#define NUM_IDS 256
#define COLS 4
#define COL_BYTES 32
#define BLOCK_BYTES 128
#define AGE_CAP_RESET 10240u
#define AGE_CAP_FIELD 0x3fffu
#define UPDATE_INTERVAL_FIELD 0xffffffu
#define ERROR_AGE_BOUND 4
#define WINDOW 32          // M, a read/write window with its switch
#define WINDOW_REACH 30    // clocks of a window left for one chunk
#define EXTENSION_SLACK 4  // clocks of a window extension beyond the urgent ACT's columns
#define FORCED_BURST 8     // forced banks of one tick that may pay by REFpb
#define REQUEST_GAP 5      // clocks between two refresh commands of a PC
#define REFRESH_PICK_LAG 3 // clocks from the end of tRREFD to the next REFpb
#define UPDATE_QUIESCE 96  // one controller-update quiesce
#define TICKS_MAX 32       // largest tick count that may close the sum of S
#define PRECHARGE_MIN 6    // slots after a bank closes
#define COLUMN_GAP_MIN 2   // slots between columns of one bank, which never share a clock
#define ROW_PIPELINE 3     // clocks before the scheduler sees an urgent ACT wait
#define SERVICE_READY 40   // clocks from the last timing write to a valid S
#define BOUND_SLACK 4      // clocks ERROR.AGE_BOUND may lag its setting
#define WR_DATA_DELAY 2
#define BURST_FIXED 0
#define BURST_WRAP 2
#define CMD_ACT 0
#define CMD_REFPB 3
#define NUM_BANK_SLOTS 64
#define CMD_SRE 6
#define CMD_SRX 7
#define NONE UINT32_MAX
#define NO_ROW 0xffffu
#define SCAN_BACK 256

static const uint32_t mask_reset[5] = {0x0421, 0x0842, 0x1084, 0x2108, 0x4210};
static const uint32_t timing_reset[RSD_NUM_TIMINGS] = {12, 12, 25, 36, 2,   4,   12, 2,   4,  10,
                                                       7,  11, 18, 128, 280, 7, 288, 12, 12, 3120};

// GROWABLE ARRAYS
#define GROW(array, count, capacity)                                          \
  do {                                                                        \
    if ((count) == (capacity)) {                                              \
      (capacity) = (capacity) ? 2 * (capacity) : 64;                          \
      (array) = (__typeof__(array))realloc((array), (capacity) * sizeof(*(array))); \
    }                                                                         \
  } while (0)

// REQUESTS
// A request is one chunk of a burst, the run of its beats in one 128-byte block. Its wait starts at its AXI
// handshake and ends at the column command that serves its last column.
typedef struct {
  int write;
  int pc;
  int live;
  int reported;
  int cols_left;
  int cols_open;         // columns that no WR seen so far can have served
  int decided;
  int by_port;           // ended by a column command rather than an R offer
  int merged;            // a WR served it together with an older chunk
  uint32_t seq;          // place among the chunks of its PC and direction
  uint64_t start_clock;  // AXI handshake
  uint64_t accept_clock; // earliest clock its queue acceptance can have been in
  uint64_t end_clock;
  uint64_t leave_clock;  // earliest clock its entry can have left the queue
  uint32_t block;        // byte address of the block
  uint32_t strb[COLS];   // bytes of each column the beats carry
  uint8_t *data;         // write data while the chunk is filled
} request_t;

// A pending column of a write request with the image of the column after the request
typedef struct {
  uint32_t request;
  uint8_t image[COL_BYTES];
  uint32_t known;
  int covered;  // served in the latest assignment of the WRs still open
} wcol_t;

// A WR whose chunks are not yet settled, and the last chunk it serves in the latest assignment
typedef struct {
  uint64_t clock;
  uint64_t count;
  uint8_t data[COL_BYTES];
  size_t last;
} wr_t;

// A RD at the port
typedef struct {
  uint64_t clock;
  uint64_t count;  // counted clocks before the RD clock
  uint8_t data[COL_BYTES];
  int have_data;
  int owned;  // the only RD that can have served some read chunk
  uint32_t next_free;
} rd_t;

// Everything kept per column of the DRAM
typedef struct {
  uint32_t key;
  uint8_t image[COL_BYTES];
  uint32_t known;
  wcol_t *writes;  // chunks not yet settled, in AW order
  size_t num_writes;
  size_t cap_writes;
  wr_t *wrs;  // WRs not yet settled, in port order
  size_t num_wrs;
  size_t cap_wrs;
  uint32_t *reads;  // RD records
  size_t num_reads;
  size_t cap_reads;
  uint64_t wr_count;  // WRs seen, for the log
  uint64_t last_wr;
  uint64_t pending_until;  // latest WR that served a settled write chunk
} column_t;

typedef struct {
  uint32_t addr;
  int len;
  int size;
  int burst;
  int decerr;
  int beat;
  uint64_t clock;
  uint32_t request;        // chunk being filled, or NONE
  uint32_t first_request;
  uint32_t num_requests;
} burst_t;

typedef struct {
  uint32_t rd;
  uint32_t key;
  uint64_t clock;
  uint64_t count;
} port_cmd_t;

typedef struct {
  uint8_t data[BLOCK_BYTES];
  uint8_t strb[BLOCK_BYTES];
  int last;
} wbeat_t;

// Clock intervals of one bank, start included and end excluded
typedef struct {
  uint64_t start;
  uint64_t end;
} span_t;

typedef struct {
  span_t *refresh;  // tRFCpb after each REFpb
  size_t num_refresh;
  size_t cap_refresh;
  span_t *queued;  // waits of the requests to the bank
  size_t num_queued;
  size_t cap_queued;
} bank_spans_t;

typedef struct {
  port_cmd_t *item;
  size_t head;
  size_t tail;
  size_t capacity;
} cmd_fifo_t;

static struct {
  int num_banks;
  int row_bits;

  // register shadow
  uint32_t mask[5];
  uint32_t timing[RSD_NUM_TIMINGS];
  uint32_t age_cap;
  uint32_t update_interval;
  int init_started;

  // age bound
  int service_stale;             // S to be worked out again
  int64_t service_time;          // S, or -1 when no tick count closes the sum
  int64_t window_chunk;          // G
  int no_bound;                  // the registers give no bound in this clock
  int bound_shown;               // the last note said there is no bound
  uint64_t no_bound_clock;       // last clock without a bound, plus one
  uint64_t no_bound_clocks;      // clocks without a bound
  uint64_t no_bound_run;         // first clock of the current run without a bound, plus one
  uint64_t error_clock;          // last clock, plus one, in which AGE_BOUND may be set
  uint64_t clear_clock;          // last reset or W1C of AGE_BOUND
  uint64_t timing_clock;         // last timing write
  uint64_t bound_reads;          // ERROR reads checked

  // counted clocks
  uint64_t clock;
  uint64_t count[NUM_PC][3];  // up to this clock, the one before and the one before that
  uint64_t *history[NUM_PC];  // counted clocks up to each clock
  size_t num_history;
  size_t cap_history;
  int depth;
  uint32_t *order[NUM_PC][2];  // chunks of each PC and direction in acceptance order
  size_t num_order[NUM_PC][2];
  size_t cap_order[NUM_PC][2];
  int in_sr[NUM_PC];
  uint32_t xs_left[NUM_PC];
  uint32_t open_row[NUM_PC][64];

  request_t *requests;
  size_t num_requests;
  size_t cap_requests;
  uint32_t *live_writes;  // write requests still waiting
  size_t num_live_writes;
  size_t cap_live_writes;

  column_t *columns;
  size_t num_columns;
  size_t cap_columns;
  uint32_t *table;  // open hash of key to column
  size_t table_size;

  rd_t *rds;
  size_t num_rds;
  size_t cap_rds;
  uint32_t free_rd;

  burst_t *bursts;
  size_t num_bursts;
  size_t cap_bursts;
  uint32_t *w_order;  // writes awaiting beats
  size_t w_head;
  size_t w_tail;
  size_t cap_w_order;
  wbeat_t *early;
  size_t num_early;
  size_t cap_early;
  uint32_t *r_order[NUM_IDS];  // reads awaiting R beats, per ID
  size_t r_head[NUM_IDS];
  size_t r_tail[NUM_IDS];
  size_t cap_r_order[NUM_IDS];
  uint64_t *read_starts;  // start clocks of reads awaiting R, AR order
  uint32_t *read_owner;
  size_t rs_head;
  size_t rs_tail;
  size_t cap_read_starts;

  cmd_fifo_t wr_fifo[NUM_PORTS];
  cmd_fifo_t rd_fifo[NUM_PORTS];

  // results
  uint64_t wait_max[NUM_PC][2];
  uint64_t served[NUM_PC][2];
  uint64_t by_copy[NUM_PC];     // read chunks measured to the R offer
  uint64_t free_order[NUM_PC];  // read chunks measured to the latest of several RDs
  uint64_t exempted;
  bank_spans_t spans[NUM_PC][NUM_BANK_SLOTS];
  uint64_t stall[NUM_PC];

  char **messages;
  size_t num_messages;
  size_t cap_messages;
  size_t next_message;
  char text[512];
  char bound_note[256];  // latest change of the bound decision from INIT_START on, until read
} a;

static void service_self_check(void);

static void report(const char *format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof(buffer), format, args);
  va_end(args);
  GROW(a.messages, a.num_messages, a.cap_messages);
  a.messages[a.num_messages++] = strdup(buffer);
}

// ADDRESS MAP
static void decode(uint32_t addr, int *pc, uint32_t *key) {
  uint32_t row = (addr >> 15) & ((1u << a.row_bits) - 1u);
  int col = (int)((((addr >> 10) & 7u) << 2) | ((addr >> 5) & 3u));
  int p = (int)(((addr >> 7) & 1u) ^ (uint32_t)__builtin_parity(row & a.mask[0]));
  int bg = (int)(((addr >> 8) & 3u) ^ ((uint32_t)__builtin_parity(row & a.mask[1]) |
                                       ((uint32_t)__builtin_parity(row & a.mask[2]) << 1)));
  int ba = (int)(((addr >> 13) & 3u) ^ ((uint32_t)__builtin_parity(row & a.mask[3]) |
                                        ((uint32_t)__builtin_parity(row & a.mask[4]) << 1)));
  int sid = (int)((addr >> 30) & 3u);
  int bank = sid * 16 + bg * 4 + ba;
  *pc = p;
  *key = ((uint32_t)p << 26) | ((uint32_t)bank << 20) | (row << 5) | (uint32_t)col;
}

static uint32_t port_key(int pc, int bank, int col) {
  uint32_t row = a.open_row[pc][bank];
  if (row == NO_ROW) return NONE;
  return ((uint32_t)pc << 26) | ((uint32_t)bank << 20) | (row << 5) | (uint32_t)col;
}

static void key_text(uint32_t key, char *text, size_t size) {
  int bank = (int)((key >> 20) & 63u);
  snprintf(text, size, "PC%u SID %d BG %d BA %d row %u col %u", key >> 26, bank / 16, (bank / 4) % 4, bank % 4,
           (key >> 5) & 0x7fffu, key & 31u);
}

static int unmapped(uint32_t addr) { return (int)((addr >> 30) & 3u) >= a.num_banks / 16; }

// COLUMN TABLE
static size_t hash(uint32_t key) { return (size_t)((key * 0x9e3779b1u) >> 5); }

static void table_grow(void) {
  size_t old_size = a.table_size;
  uint32_t *old = a.table;
  a.table_size = old_size ? 2 * old_size : (1u << 14);
  a.table = (uint32_t *)malloc(a.table_size * sizeof(uint32_t));
  for (size_t i = 0; i < a.table_size; i++) a.table[i] = NONE;
  for (size_t i = 0; i < old_size; i++) {
    if (old[i] == NONE) continue;
    size_t j = hash(a.columns[old[i]].key) & (a.table_size - 1);
    while (a.table[j] != NONE) j = (j + 1) & (a.table_size - 1);
    a.table[j] = old[i];
  }
  free(old);
}

static column_t *column_get(uint32_t key, int create) {
  if (a.table_size) {
    size_t j = hash(key) & (a.table_size - 1);
    while (a.table[j] != NONE) {
      if (a.columns[a.table[j]].key == key) return &a.columns[a.table[j]];
      j = (j + 1) & (a.table_size - 1);
    }
  }
  if (!create) return NULL;
  if (2 * (a.num_columns + 1) > a.table_size) table_grow();
  GROW(a.columns, a.num_columns, a.cap_columns);
  size_t j = hash(key) & (a.table_size - 1);
  while (a.table[j] != NONE) j = (j + 1) & (a.table_size - 1);
  a.table[j] = (uint32_t)a.num_columns;
  column_t *c = &a.columns[a.num_columns++];
  memset(c, 0, sizeof(*c));
  c->key = key;
  return c;
}

// RD RECORDS
static uint32_t rd_new(void) {
  uint32_t id;
  if (a.free_rd != NONE) {
    id = a.free_rd;
    a.free_rd = a.rds[id].next_free;
  } else {
    GROW(a.rds, a.num_rds, a.cap_rds);
    id = (uint32_t)a.num_rds++;
  }
  memset(&a.rds[id], 0, sizeof(rd_t));
  a.rds[id].next_free = NONE;
  return id;
}

static void rd_free(uint32_t id) {
  a.rds[id].next_free = a.free_rd;
  a.free_rd = id;
}

static void fifo_push(cmd_fifo_t *f, port_cmd_t v) {
  if (f->tail == f->capacity) {
    if (f->head > 0) {
      memmove(f->item, f->item + f->head, (f->tail - f->head) * sizeof(port_cmd_t));
      f->tail -= f->head;
      f->head = 0;
    }
    if (f->tail == f->capacity) {
      f->capacity = f->capacity ? 2 * f->capacity : 16;
      f->item = (port_cmd_t *)realloc(f->item, f->capacity * sizeof(port_cmd_t));
    }
  }
  f->item[f->tail++] = v;
}

static int fifo_pop(cmd_fifo_t *f, port_cmd_t *v) {
  if (f->head == f->tail) return 0;
  *v = f->item[f->head++];
  if (f->head == f->tail) f->head = f->tail = 0;
  return 1;
}

// Oldest start clock of the reads that still wait for R, so older RD records can go.
static uint64_t oldest_read(void) {
  while (a.rs_head < a.rs_tail && !a.requests[a.read_owner[a.rs_head]].live) a.rs_head++;
  if (a.rs_head == a.rs_tail) {
    a.rs_head = a.rs_tail = 0;
    return a.clock;
  }
  return a.read_starts[a.rs_head];
}

static void prune_reads(column_t *c) {
  uint64_t horizon = oldest_read();
  size_t kept = 0;
  for (size_t i = 0; i < c->num_reads; i++) {
    rd_t *r = &a.rds[c->reads[i]];
    if (r->owned || (r->have_data && r->clock <= horizon)) rd_free(c->reads[i]);
    else c->reads[kept++] = c->reads[i];
  }
  c->num_reads = kept;
}

// REQUEST LIFE
static uint32_t request_new(int write, const burst_t *b, uint32_t block) {
  int pc;
  uint32_t key;
  decode(block, &pc, &key);
  GROW(a.requests, a.num_requests, a.cap_requests);
  uint32_t id = (uint32_t)a.num_requests++;
  request_t *r = &a.requests[id];
  memset(r, 0, sizeof(*r));
  r->write = write;
  r->pc = pc;
  r->live = 1;
  r->start_clock = b->clock;
  r->accept_clock = b->clock;
  r->block = block;
  if (write) r->data = (uint8_t *)calloc(BLOCK_BYTES, 1);
  GROW(a.order[pc][write], a.num_order[pc][write], a.cap_order[pc][write]);
  r->seq = (uint32_t)a.num_order[pc][write];
  a.order[pc][write][a.num_order[pc][write]++] = id;
  if (r->seq > 0) {
    const request_t *previous = &a.requests[a.order[pc][write][r->seq - 1]];
    if (previous->accept_clock > r->accept_clock) r->accept_clock = previous->accept_clock;
  }
  return id;
}

static uint64_t count_at(int pc, uint64_t clock) {
  if (clock >= a.num_history) return a.count[pc][0];
  return a.history[pc][clock];
}

static int by_value(const void *x, const void *y) {
  uint64_t u = *(const uint64_t *)x;
  uint64_t v = *(const uint64_t *)y;
  return u < v ? -1 : u > v;
}

// QUEUE ACCEPTANCE
// The port does not show when a chunk enters its PC queue, and a chunk can wait for an entry long after its
// handshake. Chunks enter in AR or AW order, an AXI read never takes the last read entry (one is kept for
// read-merge-write) and a write chunk that merges takes no entry. A chunk that takes an entry therefore
// enters no earlier than the clock in which all but capacity - 1 of the older chunks of its PC and direction
// have left, and an entry leaves no earlier than its last column command. Older chunks whose end is not yet
// known count as leaving at their own earliest acceptance, and only the last SCAN_BACK are looked at, which
// can only move the bound earlier.
static uint64_t accept_bound(uint32_t id) {
  request_t *r = &a.requests[id];
  uint64_t bound = r->accept_clock;
  uint32_t *list = a.order[r->pc][r->write];
  if (r->seq > 0 && a.requests[list[r->seq - 1]].accept_clock > bound) bound = a.requests[list[r->seq - 1]].accept_clock;
  int capacity = r->write ? a.depth : a.depth - 1;
  if (!(r->write && r->merged) && capacity > 0) {
    uint64_t leave[SCAN_BACK];
    int n = 0;
    for (uint32_t j = r->seq; j > 0 && n < SCAN_BACK && r->seq - j < SCAN_BACK; j--) {
      const request_t *q = &a.requests[list[j - 1]];
      if (q->write) {
        if (!q->decided || q->merged) continue;
        leave[n++] = q->end_clock;
      } else {
        leave[n++] = q->decided ? q->leave_clock : q->accept_clock;
      }
    }
    if (n >= capacity) {
      qsort(leave, (size_t)n, sizeof(uint64_t), by_value);
      if (leave[n - capacity] > bound) bound = leave[n - capacity];
    }
  }
  r->accept_clock = bound;
  return bound;
}

// A measured wait that runs through a clock in which the registers give no bound is left out, because the
// specification promises nothing for it.
static int exempt(uint64_t accept) { return a.no_bound_clock > accept; }

static void request_done(uint32_t id, uint64_t end_clock, uint64_t end_count, uint64_t leave_clock, int by_port,
                         const char *how) {
  request_t *r = &a.requests[id];
  r->live = 0;
  r->decided = 1;
  r->by_port = by_port;
  r->end_clock = end_clock;
  r->leave_clock = leave_clock;
  uint64_t accept = accept_bound(id);
  uint64_t wait = end_count > count_at(r->pc, accept) ? end_count - count_at(r->pc, accept) : 0;
  {
    int pc;
    uint32_t key;
    decode(r->block, &pc, &key);
    bank_spans_t *bank = &a.spans[pc][(key >> 20) & 63u];
    GROW(bank->queued, bank->num_queued, bank->cap_queued);
    bank->queued[bank->num_queued].start = accept;
    bank->queued[bank->num_queued++].end = end_clock + 1;
  }
  if (exempt(accept)) {
    a.exempted++;
    return;
  }
  a.served[r->pc][r->write]++;
  if (wait > a.wait_max[r->pc][r->write]) a.wait_max[r->pc][r->write] = wait;
  if (wait >= a.age_cap && !r->reported)
    report("%s chunk at %08x on PC%d handshaked in clock %llu, accepted in clock %llu at the earliest, waited "
           "%llu counted clocks to its %s in clock %llu, cap %u",
           r->write ? "write" : "read", r->block, r->pc, (unsigned long long)r->start_clock,
           (unsigned long long)accept, (unsigned long long)wait, how, (unsigned long long)end_clock, a.age_cap);
  r->reported = 1;
}

static void column_served(uint32_t id, uint64_t end_clock, uint64_t end_count, const char *how) {
  request_t *r = &a.requests[id];
  if (r->cols_left > 0 && --r->cols_left == 0) request_done(id, end_clock, end_count, end_clock, 1, how);
}

// WRITE CHUNKS
// The image of each column is kept in AW order, which is the order of the WRs to the column.
static void write_chunk_close(uint32_t id) {
  request_t *r = &a.requests[id];
  int cols = 0;
  for (int col = 0; col < COLS; col++) {
    uint32_t strobes = r->strb[col];
    if (!strobes) continue;
    int pc;
    uint32_t key;
    decode(r->block + (uint32_t)(col * COL_BYTES), &pc, &key);
    column_t *c = column_get(key, 1);
    for (int b = 0; b < COL_BYTES; b++)
      if (strobes >> b & 1u) c->image[b] = r->data[col * COL_BYTES + b];
    c->known |= strobes;
    GROW(c->writes, c->num_writes, c->cap_writes);
    wcol_t *w = &c->writes[c->num_writes++];
    w->request = id;
    memcpy(w->image, c->image, COL_BYTES);
    w->known = c->known;
    w->covered = 0;
    cols++;
  }
  r->cols_left = cols;
  r->cols_open = cols;
  free(r->data);
  r->data = NULL;
  if (!cols) {
    // A chunk without strobes never reaches the DRAM.
    r->live = 0;
    return;
  }
  GROW(a.live_writes, a.num_live_writes, a.cap_live_writes);
  a.live_writes[a.num_live_writes++] = id;
}

static void beat_range(const burst_t *b, int k, uint32_t *first, uint32_t *last) {
  uint32_t n = 1u << b->size;
  uint32_t aligned = b->addr & ~(n - 1u);
  uint32_t addr;
  if (b->burst == BURST_FIXED) {
    addr = b->addr;
  } else if (b->burst == BURST_WRAP) {
    uint32_t total = n * (uint32_t)(b->len + 1);
    uint32_t lower = b->addr & ~(total - 1u);
    addr = lower + ((b->addr - lower + (uint32_t)k * n) & (total - 1u));
  } else {
    addr = k == 0 ? b->addr : aligned + (uint32_t)k * n;
  }
  *first = addr;
  *last = (addr & ~(n - 1u)) + n - 1u;
}

static void apply_beat(const wbeat_t *beat) {
  if (a.w_head == a.w_tail) return;
  burst_t *b = &a.bursts[a.w_order[a.w_head]];
  int k = b->beat++;
  uint32_t first, last;
  beat_range(b, k, &first, &last);
  uint32_t block = first & ~(uint32_t)(BLOCK_BYTES - 1);
  if (!b->decerr) {
    if (b->request != NONE && a.requests[b->request].block != block) {
      write_chunk_close(b->request);
      b->request = NONE;
    }
    if (b->request == NONE) b->request = request_new(1, b, block);
    request_t *r = &a.requests[b->request];
    for (uint32_t lane = first & (BLOCK_BYTES - 1); lane <= (last & (BLOCK_BYTES - 1)); lane++) {
      if (!beat->strb[lane]) continue;
      r->data[lane] = beat->data[lane];
      r->strb[lane / COL_BYTES] |= 1u << (lane % COL_BYTES);
    }
  }
  if (k >= b->len || beat->last) {
    if (b->request != NONE) write_chunk_close(b->request);
    b->request = NONE;
    a.w_head++;
    if (a.w_head == a.w_tail) a.w_head = a.w_tail = 0;
  }
}

// REFRESH STALL
// The clocks in which a bank spends tRFCpb after a REFpb while a request to it waits, from the REFpb clock
// to the end of tRFCpb in whole clocks. A request waits from its earliest acceptance to its last column.
static int by_start(const void *x, const void *y) {
  const span_t *u = (const span_t *)x;
  const span_t *v = (const span_t *)y;
  return u->start < v->start ? -1 : u->start > v->start;
}

static void stall_fold(void) {
  for (int pc = 0; pc < NUM_PC; pc++) {
    for (int b = 0; b < NUM_BANK_SLOTS; b++) {
      bank_spans_t *bank = &a.spans[pc][b];
      if (bank->num_queued && bank->num_refresh) {
        qsort(bank->queued, bank->num_queued, sizeof(span_t), by_start);
        size_t merged = 0;
        for (size_t i = 0; i < bank->num_queued; i++) {
          if (merged && bank->queued[i].start <= bank->queued[merged - 1].end) {
            if (bank->queued[i].end > bank->queued[merged - 1].end) bank->queued[merged - 1].end = bank->queued[i].end;
          } else {
            bank->queued[merged++] = bank->queued[i];
          }
        }
        for (size_t w = 0; w < bank->num_refresh; w++)
          for (size_t i = 0; i < merged; i++) {
            uint64_t start = bank->queued[i].start > bank->refresh[w].start ? bank->queued[i].start : bank->refresh[w].start;
            uint64_t end = bank->queued[i].end < bank->refresh[w].end ? bank->queued[i].end : bank->refresh[w].end;
            if (end > start) a.stall[pc] += end - start;
          }
      }
      free(bank->queued);
      free(bank->refresh);
      memset(bank, 0, sizeof(*bank));
    }
  }
}

// SETUP AND RESET
static void free_state(void) {
  for (size_t i = 0; i < a.num_columns; i++) {
    free(a.columns[i].writes);
    free(a.columns[i].wrs);
    free(a.columns[i].reads);
  }
  free(a.columns);
  free(a.table);
  for (size_t i = 0; i < a.num_requests; i++) free(a.requests[i].data);
  free(a.requests);
  free(a.live_writes);
  free(a.rds);
  free(a.bursts);
  free(a.w_order);
  free(a.early);
  for (int id = 0; id < NUM_IDS; id++) free(a.r_order[id]);
  free(a.read_starts);
  for (int pc = 0; pc < NUM_PC; pc++) {
    free(a.order[pc][0]);
    free(a.order[pc][1]);
  }
  free(a.read_owner);
  for (int p = 0; p < NUM_PORTS; p++) {
    free(a.wr_fifo[p].item);
    free(a.rd_fifo[p].item);
  }
}

void rsd_age_init(int num_banks, int queue_depth, int row_bits) {
  a.depth = queue_depth;
  a.num_banks = num_banks;
  a.row_bits = row_bits;
  a.free_rd = NONE;
  rsd_age_reset();
  service_self_check();
}

// Every request in flight is lost with the block, and the registers return to their reset values.
void rsd_age_reset(void) {
  uint64_t clock = a.clock;
  uint64_t count[NUM_PC];
  stall_fold();
  uint64_t wait_max[NUM_PC][2], served[NUM_PC][2], by_copy[NUM_PC], free_order[NUM_PC], exempted = a.exempted;
  uint64_t no_bound_clocks = a.no_bound_clocks, bound_reads = a.bound_reads;
  uint64_t stall[NUM_PC] = {a.stall[0], a.stall[1]};
  char **messages = a.messages;
  size_t num_messages = a.num_messages, cap_messages = a.cap_messages, next_message = a.next_message;
  int num_banks = a.num_banks, row_bits = a.row_bits, depth = a.depth;
  uint64_t *history[NUM_PC] = {a.history[0], a.history[1]};
  size_t num_history = a.num_history, cap_history = a.cap_history;
  for (int pc = 0; pc < NUM_PC; pc++) count[pc] = a.count[pc][0];
  memcpy(wait_max, a.wait_max, sizeof(wait_max));
  memcpy(served, a.served, sizeof(served));
  memcpy(by_copy, a.by_copy, sizeof(by_copy));
  memcpy(free_order, a.free_order, sizeof(free_order));
  free_state();
  memset(&a, 0, sizeof(a));
  a.num_banks = num_banks;
  a.row_bits = row_bits;
  a.depth = depth;
  a.clock = clock;
  for (int pc = 0; pc < NUM_PC; pc++) a.history[pc] = history[pc];
  a.num_history = num_history;
  a.cap_history = cap_history;
  for (int pc = 0; pc < NUM_PC; pc++)
    for (int k = 0; k < 3; k++) a.count[pc][k] = count[pc];
  memcpy(a.wait_max, wait_max, sizeof(wait_max));
  memcpy(a.served, served, sizeof(served));
  memcpy(a.by_copy, by_copy, sizeof(by_copy));
  memcpy(a.free_order, free_order, sizeof(free_order));
  a.exempted = exempted;
  a.no_bound_clocks = no_bound_clocks;
  a.bound_reads = bound_reads;
  a.stall[0] = stall[0];
  a.stall[1] = stall[1];
  a.messages = messages;
  a.num_messages = num_messages;
  a.cap_messages = cap_messages;
  a.next_message = next_message;
  a.free_rd = NONE;
  memcpy(a.mask, mask_reset, sizeof(a.mask));
  memcpy(a.timing, timing_reset, sizeof(a.timing));
  a.age_cap = AGE_CAP_RESET;
  a.service_stale = 1;
  a.clear_clock = clock;
  a.timing_clock = clock;
  for (int pc = 0; pc < NUM_PC; pc++)
    for (int bank = 0; bank < 64; bank++) a.open_row[pc][bank] = NO_ROW;
}

// REGISTERS
static uint32_t merge(uint32_t old, uint32_t data, int strb, uint32_t field) {
  uint32_t lanes = 0;
  for (int k = 0; k < 4; k++)
    if (strb >> k & 1) lanes |= 0xffu << (8 * k);
  return ((old & ~lanes) | (data & lanes)) & field;
}

void rsd_age_apb_write(int offset, int data, int strb) {
  uint32_t o = (uint32_t)offset;
  uint32_t d = (uint32_t)data;
  uint32_t row_field = (1u << a.row_bits) - 1u;
  if (o == RSD_REG_AGE_CAP) a.age_cap = merge(a.age_cap, d, strb, AGE_CAP_FIELD);
  if (o == RSD_REG_UPDATE_INTERVAL) a.update_interval = merge(a.update_interval, d, strb, UPDATE_INTERVAL_FIELD);
  if (o == RSD_REG_CTRL && (strb & 1) && (d & RSD_CTRL_INIT_START)) a.init_started = 1;
  if (o == RSD_REG_ERROR && (strb & 1) && (d & RSD_ERROR_AGE_BOUND)) a.clear_clock = a.clock;
  for (int n = 0; n < RSD_NUM_TIMINGS; n++) {
    if (o != RSD_REG_TIMING(n)) continue;
    a.timing[n] = merge(a.timing[n], d, strb, n == RSD_TIMING_REFI ? RSD_TIMING_REFI_MAX : RSD_TIMING_MAX);
    a.timing_clock = a.clock;
    a.service_stale = 1;
  }
  if (o == RSD_REG_MASK_PC) a.mask[0] = merge(a.mask[0], d, strb, row_field);
  if (o == RSD_REG_MASK_BG0) a.mask[1] = merge(a.mask[1], d, strb, row_field);
  if (o == RSD_REG_MASK_BG1) a.mask[2] = merge(a.mask[2], d, strb, row_field);
  if (o == RSD_REG_MASK_BA0) a.mask[3] = merge(a.mask[3], d, strb, row_field);
  if (o == RSD_REG_MASK_BA1) a.mask[4] = merge(a.mask[4], d, strb, row_field);
}

// AGE BOUND
// S and G follow the age cap section term by term, in clocks, from the slot counts of the timing registers.
// A same-group limit counts at least as its other-group partner, and tCCDL at least as one clock.
typedef struct {
  int64_t precharge;    // P
  int64_t closed_act;   // Q
  int64_t open_read;    // O_R
  int64_t open_write;   // O_W
  int64_t cycle_read;   // C_R
  int64_t cycle_write;  // C_W
  int64_t turnaround;   // U
  int64_t extension;    // E
  int64_t rows;         // R
  int64_t bank_free;    // H
  int64_t per_tick;     // F
  int64_t once;         // A
  int64_t interval;     // I
  int64_t ticks;        // n, or -1 when no count closes the sum
  int64_t service;      // S, or -1
  int64_t window;       // G
} service_terms_t;

static int64_t max2(int64_t x, int64_t y) { return x > y ? x : y; }
static int64_t slots(int64_t x) { return (x + 1) / 2; }

static service_terms_t service_terms(const uint32_t *t, int depth) {
  service_terms_t s;
  int64_t columns = 3 * max2(t[RSD_TIMING_CCDL], COLUMN_GAP_MIN);
  int64_t act_gap = max2(t[RSD_TIMING_RRDL], t[RSD_TIMING_RRDS]);
  int64_t spacing = max2(slots(t[RSD_TIMING_RC]), max2(slots(act_gap), slots(t[RSD_TIMING_FAW])));
  int64_t wr2rd = max2(t[RSD_TIMING_WR2RDL], t[RSD_TIMING_WR2RDS]);
  int64_t refresh_spacing = slots(t[RSD_TIMING_RREFD]);
  int64_t forced_burst =
      FORCED_BURST * (REQUEST_GAP + max2(REQUEST_GAP, refresh_spacing + REFRESH_PICK_LAG)) + refresh_spacing +
      slots(t[RSD_TIMING_RFCPB]);

  s.precharge = slots(max2(t[RSD_TIMING_RP], PRECHARGE_MIN));
  s.closed_act = max2(s.precharge, slots(t[RSD_TIMING_RREFD]) + ROW_PIPELINE);
  s.open_read = slots(max2(t[RSD_TIMING_RAS], t[RSD_TIMING_RCD] + columns + t[RSD_TIMING_RTP]));
  s.open_write = slots(max2(t[RSD_TIMING_RAS], t[RSD_TIMING_RCD] + columns + t[RSD_TIMING_WR2PRE]));
  s.cycle_read = max2(spacing, s.open_read + s.closed_act);
  s.cycle_write = max2(spacing, s.open_write + s.closed_act);
  s.turnaround = slots(max2(wr2rd, t[RSD_TIMING_RD2WR]));
  s.extension = slots(t[RSD_TIMING_RCD] + columns) + EXTENSION_SLACK;
  s.rows = (int64_t)depth * max2(s.cycle_read + s.cycle_write + 2 * s.turnaround, 2 * WINDOW + s.extension);
  s.bank_free = max2(slots(t[RSD_TIMING_RC]), max2(s.open_read, s.open_write) + s.precharge);
  s.per_tick = s.bank_free + max2(forced_burst, slots(t[RSD_TIMING_RFCAB])) + WINDOW + s.extension;
  s.once = slots(t[RSD_TIMING_RFCAB]) + 1 + 2 * UPDATE_QUIESCE;
  s.interval = t[RSD_TIMING_REFI] >> 3;
  s.window = max2(slots(max2(t[RSD_TIMING_RAS], max2(t[RSD_TIMING_RTP], t[RSD_TIMING_WR2PRE]))) + s.closed_act,
                  slots(t[RSD_TIMING_RC])) +
             slots(t[RSD_TIMING_RCD] + columns);

  s.ticks = -1;
  s.service = -1;
  for (int64_t n = 1; n <= TICKS_MAX; n++) {
    if (s.rows + s.once + n * s.per_tick < n * s.interval) {
      s.ticks = n;
      s.service = s.rows + s.once + n * s.per_tick;
      break;
    }
  }
  return s;
}

// Worked example of the age cap section at the reset registers, printed with every run. A drift fails the
// first clock of every run.
static void service_self_check(void) {
  static const struct {
    int depth;
    service_terms_t terms;
  } worked[2] = {
      {32, {6, 7, 13, 18, 20, 25, 6, 13, 2464, 24, 233, 333, 390, 18, 6991, 29}},
      {8, {6, 7, 13, 18, 20, 25, 6, 13, 616, 24, 233, 333, 390, 7, 2580, 29}},
  };
  static const char *names[] = {"P", "Q", "O_R", "O_W", "C_R", "C_W", "U", "E", "R",
                                "H", "F", "A", "I", "n", "S", "G"};
  for (int k = 0; k < 2; k++) {
    service_terms_t s = service_terms(timing_reset, worked[k].depth);
    const int64_t *got = &s.precharge;
    const int64_t *want = &worked[k].terms.precharge;
    char line[256];
    size_t used = (size_t)snprintf(line, sizeof(line), "age model: S at the reset registers, depth %d:", worked[k].depth);
    for (size_t term = 0; term < sizeof(names) / sizeof(names[0]); term++) {
      if (used < sizeof(line))
        used += (size_t)snprintf(line + used, sizeof(line) - used, " %s %lld", names[term], (long long)got[term]);
      if (got[term] != want[term])
        report("S at the reset registers, depth %d: %s is %lld, the specification's example gives %lld",
               worked[k].depth, names[term], (long long)got[term], (long long)want[term]);
    }
    printf("%s\n", line);
  }
  fflush(stdout);
}

static void service_work(void) {
  service_terms_t s = service_terms(a.timing, a.depth);
  a.service_time = s.service;
  a.window_chunk = s.window;
  a.service_stale = 0;
}

static int bound_missing(void) {
  if (a.service_stale) service_work();
  if (a.service_time < 0 || a.window_chunk > WINDOW_REACH) return 1;
  if ((int64_t)a.age_cap < a.service_time) return 1;
  return a.update_interval >= 1 && (int64_t)a.update_interval <= a.service_time - 1;
}

// Until S is ready after a timing write, AGE_BOUND may follow either set, so it may be set but need not be.
static void bound_clock(void) {
  a.no_bound = bound_missing();
  if ((a.init_started && a.no_bound) != a.bound_shown) {
    a.bound_shown = a.init_started && a.no_bound;
    snprintf(a.bound_note, sizeof(a.bound_note),
             "registers give %s from clock %llu (AGE_CAP %u, UPDATE_INTERVAL %u, S %lld, G %lld)",
             a.no_bound ? "no age bound" : "an age bound", (unsigned long long)a.clock, a.age_cap,
             a.update_interval, (long long)a.service_time, (long long)a.window_chunk);
  }
  if (a.no_bound) {
    a.no_bound_clock = a.clock + 1;
    a.no_bound_clocks++;
  }
  int settled = a.clock >= a.timing_clock + SERVICE_READY;
  if (!a.init_started || !a.no_bound || !settled) a.no_bound_run = 0;
  else if (!a.no_bound_run) a.no_bound_run = a.clock + 1;
  if (a.init_started && (a.no_bound || !settled)) a.error_clock = a.clock + 1;
}

// An ERROR read shows AGE_BOUND set once a setting without a bound has stood from INIT_START on for
// BOUND_SLACK clocks, and clear when no such setting stood since the last clear, within the same slack.
// Returns 1 when a read in this clock must show the bit, 0 when it must not and -1 when either is allowed.
int rsd_age_bound_expected(void) {
  uint64_t since = a.clear_clock > a.no_bound_run ? a.clear_clock : a.no_bound_run;
  if (a.no_bound_run && a.clock >= since + BOUND_SLACK) return 1;
  if (a.error_clock == 0 || a.error_clock + BOUND_SLACK <= a.clear_clock) return 0;
  return -1;
}

void rsd_age_apb_read(int offset, int data) {
  if ((uint32_t)offset != RSD_REG_ERROR) return;
  int set = ((uint32_t)data & RSD_ERROR_AGE_BOUND) != 0;
  int expected = rsd_age_bound_expected();
  a.bound_reads++;
  if (!set && expected == 1)
    report("ERROR.AGE_BOUND clear in clock %llu, but the registers give no bound since clock %llu (AGE_CAP %u, "
           "UPDATE_INTERVAL %u, S %lld, G %lld)",
           (unsigned long long)a.clock, (unsigned long long)(a.no_bound_run - 1), a.age_cap, a.update_interval,
           (long long)a.service_time, (long long)a.window_chunk);
  if (set && expected == 0)
    report("ERROR.AGE_BOUND set in clock %llu, but the registers give a bound since clock %llu (AGE_CAP %u, "
           "UPDATE_INTERVAL %u, S %lld, G %lld)",
           (unsigned long long)a.clock, (unsigned long long)a.clear_clock, a.age_cap, a.update_interval,
           (long long)a.service_time, (long long)a.window_chunk);
}

// CLOCKS
// A clock counts unless an update handshake is up at the port or the PC is in self-refresh, which runs from
// the clock after its SRE to the SRX clock plus tXS rounded up to whole clocks.
void rsd_age_clock(long long clock, int update, int row_valid, int row_cmd0, int row_cmd1) {
  int row_cmd[NUM_PC] = {row_cmd0, row_cmd1};
  a.clock = (uint64_t)clock;
  for (int pc = 0; pc < NUM_PC; pc++) {
    int sre = (row_valid >> pc & 1) && row_cmd[pc] == CMD_SRE;
    int srx = (row_valid >> pc & 1) && row_cmd[pc] == CMD_SRX;
    int sr_clock = a.in_sr[pc] || srx || a.xs_left[pc] > 0;
    if (srx) {
      a.in_sr[pc] = 0;
      a.xs_left[pc] = (a.timing[RSD_TIMING_XS] + 1) / 2;
    } else if (a.xs_left[pc] > 0) {
      a.xs_left[pc]--;
    }
    if (sre) a.in_sr[pc] = 1;
    a.count[pc][2] = a.count[pc][1];
    a.count[pc][1] = a.count[pc][0];
    a.count[pc][0] += (update || sr_clock) ? 0 : 1;
  }
  while (a.num_history <= a.clock) {
    if (a.num_history == a.cap_history) {
      a.cap_history = a.cap_history ? 2 * a.cap_history : 65536;
      for (int pc = 0; pc < NUM_PC; pc++)
        a.history[pc] = (uint64_t *)realloc(a.history[pc], a.cap_history * sizeof(uint64_t));
    }
    for (int pc = 0; pc < NUM_PC; pc++) a.history[pc][a.num_history] = a.count[pc][0];
    a.num_history++;
  }
  bound_clock();
}

void rsd_age_row(int pc, int cmd, int bank, int row) {
  if (cmd == CMD_ACT) a.open_row[pc][bank & 63] = (uint32_t)row;
  if (cmd == CMD_REFPB) {
    bank_spans_t *b = &a.spans[pc][bank & 63];
    GROW(b->refresh, b->num_refresh, b->cap_refresh);
    b->refresh[b->num_refresh].start = a.clock;
    b->refresh[b->num_refresh++].end = a.clock + (a.timing[RSD_TIMING_RFCPB] + 1) / 2;
  }
}

// AXI HANDSHAKES
void rsd_age_aw(int addr, int len, int size, int burst) {
  GROW(a.bursts, a.num_bursts, a.cap_bursts);
  uint32_t id = (uint32_t)a.num_bursts++;
  burst_t *b = &a.bursts[id];
  memset(b, 0, sizeof(*b));
  b->addr = (uint32_t)addr;
  b->len = len;
  b->size = size;
  b->burst = burst;
  b->decerr = unmapped((uint32_t)addr);
  b->clock = a.clock;
  b->request = NONE;
  if (a.w_tail == a.cap_w_order) {
    if (a.w_head > 0) {
      memmove(a.w_order, a.w_order + a.w_head, (a.w_tail - a.w_head) * sizeof(uint32_t));
      a.w_tail -= a.w_head;
      a.w_head = 0;
    }
    GROW(a.w_order, a.w_tail, a.cap_w_order);
  }
  a.w_order[a.w_tail++] = id;
  size_t taken = 0;
  while (taken < a.num_early && a.w_head != a.w_tail) apply_beat(&a.early[taken++]);
  memmove(a.early, a.early + taken, (a.num_early - taken) * sizeof(wbeat_t));
  a.num_early -= taken;
}

void rsd_age_w(const svBitVecVal *data, const svBitVecVal *strb, int last) {
  wbeat_t beat;
  for (int i = 0; i < BLOCK_BYTES; i++) {
    beat.data[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    beat.strb[i] = (uint8_t)((strb[i / 32] >> (i % 32)) & 1u);
  }
  beat.last = last;
  if (a.w_head == a.w_tail) {
    GROW(a.early, a.num_early, a.cap_early);
    a.early[a.num_early++] = beat;
    return;
  }
  apply_beat(&beat);
}

void rsd_age_ar(int id, int addr, int len, int size, int burst) {
  GROW(a.bursts, a.num_bursts, a.cap_bursts);
  uint32_t index = (uint32_t)a.num_bursts++;
  burst_t *b = &a.bursts[index];
  memset(b, 0, sizeof(*b));
  b->addr = (uint32_t)addr;
  b->len = len;
  b->size = size;
  b->burst = burst;
  b->decerr = unmapped((uint32_t)addr);
  b->clock = a.clock;
  b->request = NONE;
  b->first_request = (uint32_t)a.num_requests;
  if (!b->decerr) {
    uint32_t current = NONE;
    for (int k = 0; k <= len; k++) {
      uint32_t first, last;
      beat_range(b, k, &first, &last);
      uint32_t block = first & ~(uint32_t)(BLOCK_BYTES - 1);
      if (current == NONE || a.requests[current].block != block) {
        current = request_new(0, b, block);
        b->num_requests++;
        if (a.rs_tail == a.cap_read_starts) {
          if (a.rs_head > 0) {
            memmove(a.read_starts, a.read_starts + a.rs_head, (a.rs_tail - a.rs_head) * sizeof(uint64_t));
            memmove(a.read_owner, a.read_owner + a.rs_head, (a.rs_tail - a.rs_head) * sizeof(uint32_t));
            a.rs_tail -= a.rs_head;
            a.rs_head = 0;
          }
          if (a.rs_tail == a.cap_read_starts) {
            a.cap_read_starts = a.cap_read_starts ? 2 * a.cap_read_starts : 256;
            a.read_starts = (uint64_t *)realloc(a.read_starts, a.cap_read_starts * sizeof(uint64_t));
            a.read_owner = (uint32_t *)realloc(a.read_owner, a.cap_read_starts * sizeof(uint32_t));
          }
        }
        a.read_starts[a.rs_tail] = a.clock;
        a.read_owner[a.rs_tail++] = current;
      }
      request_t *r = &a.requests[current];
      for (uint32_t byte = first; byte <= last; byte++) r->strb[(byte >> 5) & 3u] |= 1u << (byte & 31u);
    }
  }
  int key = id & (NUM_IDS - 1);
  if (a.r_tail[key] == a.cap_r_order[key]) {
    if (a.r_head[key] > 0) {
      memmove(a.r_order[key], a.r_order[key] + a.r_head[key], (a.r_tail[key] - a.r_head[key]) * sizeof(uint32_t));
      a.r_tail[key] -= a.r_head[key];
      a.r_head[key] = 0;
    }
    GROW(a.r_order[key], a.r_tail[key], a.cap_r_order[key]);
  }
  a.r_order[key][a.r_tail[key]++] = index;
}

// READ MATCHING
// A read chunk is decided when its first beat is offered on R, which carries the whole block. The RD of a
// column can be any RD to it after the chunk's earliest acceptance whose data reached the port by the offer
// and equals the beat's bytes. Reads of one column are not ordered against each other, so when several RDs
// qualify the chunk is measured to the latest of them, which is never before its own RD. A single qualifying
// RD is the chunk's own, and no later chunk can take it. A column that an older write can have forwarded, or
// that no RD matches, ends at the offer, because a copy does not show at the port.
static int copy_possible(const column_t *c, uint64_t accept) {
  return c->num_writes > 0 || c->pending_until > accept;
}

static void read_chunk_decide(uint32_t id, const uint8_t *rdata) {
  request_t *r = &a.requests[id];
  uint64_t accept = accept_bound(id);
  uint64_t end = 0;
  uint64_t end_clock = 0;
  uint64_t leave_clock = accept;
  int offered = 0;
  int free_order = 0;
  for (int col = 0; col < COLS; col++) {
    if (!r->strb[col]) continue;
    int pc;
    uint32_t key;
    decode(r->block + (uint32_t)(col * COL_BYTES), &pc, &key);
    column_t *c = column_get(key, 0);
    uint32_t earliest = NONE;
    uint32_t latest = NONE;
    size_t candidates = 0;
    if (c && !copy_possible(c, accept)) {
      prune_reads(c);
      for (size_t i = 0; i < c->num_reads; i++) {
        rd_t *rd = &a.rds[c->reads[i]];
        if (rd->owned || !rd->have_data || rd->clock < accept || rd->clock <= r->start_clock) continue;
        int same = 1;
        for (int b = 0; b < COL_BYTES && same; b++)
          if ((r->strb[col] >> b & 1u) && rd->data[b] != rdata[col * COL_BYTES + b]) same = 0;
        if (!same) continue;
        candidates++;
        if (earliest == NONE || rd->clock < a.rds[earliest].clock) earliest = c->reads[i];
        if (latest == NONE || rd->clock > a.rds[latest].clock) latest = c->reads[i];
      }
    }
    uint64_t col_end;
    uint64_t col_clock;
    if (candidates) {
      if (candidates == 1) a.rds[latest].owned = 1;
      else free_order = 1;
      col_end = a.rds[latest].count;
      col_clock = a.rds[latest].clock;
      if (a.rds[earliest].clock > leave_clock) leave_clock = a.rds[earliest].clock;
    } else {
      col_end = a.count[r->pc][1];
      col_clock = a.clock;
      offered = 1;
    }
    if (col_end > end) end = col_end;
    if (col_clock > end_clock) end_clock = col_clock;
  }
  if (offered) a.by_copy[r->pc]++;
  else if (free_order) a.free_order[r->pc]++;
  r->cols_left = 0;
  request_done(id, end_clock, end, leave_clock, !offered,
               offered ? "R offer (copy possible)" : free_order ? "latest matching RD" : "last RD");
}

void rsd_age_r(int id, const svBitVecVal *data, int handshake) {
  int key = id & (NUM_IDS - 1);
  if (a.r_head[key] == a.r_tail[key]) return;
  burst_t *b = &a.bursts[a.r_order[key][a.r_head[key]]];
  if (!b->decerr) {
    uint32_t chunk = 0;
    uint32_t previous = NONE;
    for (int k = 0; k <= b->beat; k++) {
      uint32_t first, last;
      beat_range(b, k, &first, &last);
      uint32_t block = first & ~(uint32_t)(BLOCK_BYTES - 1);
      if (previous != NONE && block != previous) chunk++;
      previous = block;
    }
    uint32_t id = b->first_request + chunk;
    if (chunk < b->num_requests && a.requests[id].live) {
      uint8_t rdata[BLOCK_BYTES];
      for (int i = 0; i < BLOCK_BYTES; i++) rdata[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
      read_chunk_decide(id, rdata);
    }
  }
  if (!handshake) return;
  if (b->beat++ >= b->len) {
    a.r_head[key]++;
    if (a.r_head[key] == a.r_tail[key]) a.r_head[key] = a.r_tail[key] = 0;
  }
}

// PHY COLUMN COMMANDS AND DATA
void rsd_age_col(int port, int write, int bank, int col) {
  int pc = port / 2;
  port_cmd_t cmd;
  cmd.key = port_key(pc, bank, col);
  cmd.clock = a.clock;
  cmd.count = a.count[pc][1];
  cmd.rd = NONE;
  if (write) {
    fifo_push(&a.wr_fifo[port], cmd);
    return;
  }
  if (cmd.key != NONE && oldest_read() < a.clock) {
    column_t *c = column_get(cmd.key, 1);
    uint32_t rd = rd_new();
    a.rds[rd].clock = a.clock;
    a.rds[rd].count = cmd.count;
    GROW(c->reads, c->num_reads, c->cap_reads);
    c->reads[c->num_reads++] = rd;
    cmd.rd = rd;
  }
  fifo_push(&a.rd_fifo[port], cmd);
}

void rsd_age_rdata(int port, const svBitVecVal *data) {
  port_cmd_t cmd;
  if (!fifo_pop(&a.rd_fifo[port], &cmd)) return;
  if (cmd.rd == NONE) return;
  rd_t *rd = &a.rds[cmd.rd];
  for (int b = 0; b < COL_BYTES; b++) rd->data[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
  rd->have_data = 1;
}

// WR MATCHING
// The specification fixes which chunks a WR can serve, but not always which ones it does. The WRs of a column
// follow AW order, and a write entry holds a run of consecutive chunks of its block, so each WR serves the
// oldest unserved chunks of its column up to one whose column image it carries, all handshaked before it.
// When chunks carry identical data, a WR can end its run at more than one of them, and only the WRs that
// follow tell which. The checker keeps the WRs of a column open while that is undecided, and gives each the
// latest possible end, found backwards from the newest WR. That assignment ends every chunk as early as the
// WRs seen so far allow, and a later WR can only move a chunk's end later. A WR is settled once the earliest
// possible end, found forwards, equals the latest, or once the age cap has passed since it, because a chunk
// that a later WR still had to serve would then have waited past the cap anyway.
static int wr_matches(const wcol_t *w, const wr_t *wr) {
  if (a.requests[w->request].start_clock >= wr->clock) return 0;
  for (int b = 0; b < COL_BYTES; b++)
    if ((w->known >> b & 1u) && w->image[b] != wr->data[b]) return 0;
  return 1;
}

static void cover(wcol_t *w, int covered) {
  if (w->covered == covered) return;
  w->covered = covered;
  request_t *r = &a.requests[w->request];
  r->cols_open += covered ? -1 : 1;
}

// Latest end of every open WR, newest first. Returns 0 when no assignment exists.
static int column_assign(column_t *c) {
  size_t limit = c->num_writes;
  for (size_t j = c->num_wrs; j-- > 0;) {
    size_t i = limit;
    while (i-- > 0 && !wr_matches(&c->writes[i], &c->wrs[j])) {
    }
    if (i == SIZE_MAX) return 0;
    c->wrs[j].last = i;
    limit = i;
  }
  size_t covered = c->num_wrs ? c->wrs[c->num_wrs - 1].last + 1 : 0;
  for (size_t i = 0; i < c->num_writes; i++) cover(&c->writes[i], i < covered);
  return 1;
}

// The WRs up to and including index upto leave their chunks, each run ending at its latest end.
static void column_settle(column_t *c, size_t upto) {
  size_t first = 0;
  size_t last = c->wrs[upto].last;
  for (size_t j = 0; j <= upto; j++) {
    for (size_t i = first; i <= c->wrs[j].last; i++) {
      if (i > first) a.requests[c->writes[i].request].merged = 1;
      if (c->wrs[j].clock > c->pending_until) c->pending_until = c->wrs[j].clock;
      column_served(c->writes[i].request, c->wrs[j].clock, c->wrs[j].count, "last WR");
    }
    first = c->wrs[j].last + 1;
  }
  memmove(c->writes, c->writes + last + 1, (c->num_writes - last - 1) * sizeof(wcol_t));
  c->num_writes -= last + 1;
  memmove(c->wrs, c->wrs + upto + 1, (c->num_wrs - upto - 1) * sizeof(wr_t));
  c->num_wrs -= upto + 1;
  for (size_t j = 0; j < c->num_wrs; j++) c->wrs[j].last -= last + 1;
}

static void column_settle_decided(column_t *c) {
  size_t next = 0;
  size_t decided = SIZE_MAX;
  for (size_t j = 0; j < c->num_wrs; j++) {
    size_t i = next;
    while (i < c->num_writes && !wr_matches(&c->writes[i], &c->wrs[j])) i++;
    if (i == c->wrs[j].last) decided = j;
    next = i + 1;
  }
  if (decided != SIZE_MAX) column_settle(c, decided);
}

static void column_settle_old(column_t *c) {
  int pc = (int)(c->key >> 26);
  while (c->num_wrs && a.count[pc][0] >= c->wrs[0].count + a.age_cap) column_settle(c, 0);
}

void rsd_age_wdata(int port, const svBitVecVal *data) {
  port_cmd_t cmd;
  char where[96];
  if (!fifo_pop(&a.wr_fifo[port], &cmd)) {
    report("write data on port %d in clock %llu without a WR", port, (unsigned long long)a.clock);
    return;
  }
  if (a.clock != cmd.clock + WR_DATA_DELAY)
    report("write data on port %d in clock %llu for the WR of clock %llu", port, (unsigned long long)a.clock,
           (unsigned long long)cmd.clock);
  column_t *c = cmd.key == NONE ? NULL : column_get(cmd.key, 0);
  int matched = 0;
  if (c) {
    c->wr_count++;
    c->last_wr = cmd.clock;
    GROW(c->wrs, c->num_wrs, c->cap_wrs);
    wr_t *wr = &c->wrs[c->num_wrs++];
    wr->clock = cmd.clock;
    wr->count = cmd.count;
    for (int b = 0; b < COL_BYTES; b++) wr->data[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
    matched = column_assign(c);
    if (!matched) {
      c->num_wrs--;
      column_assign(c);
    }
  }
  if (!matched) {
    key_text(cmd.key, where, sizeof(where));
    report("WR on port %d in clock %llu to %s carries the data of no waiting write chunk", port,
           (unsigned long long)cmd.clock, cmd.key == NONE ? "a bank with no ACT" : where);
    return;
  }
  column_settle_decided(c);
  column_settle_old(c);
}

// A write chunk still waiting after the WRs up to two clocks ago have been matched fails once its wait reaches
// the cap. Reads are decided at their R offer.
void rsd_age_clock_end(void) {
  size_t kept = 0;
  // A register write of this clock that leaves no bound exempts every wait now under way, before any is
  // held against the new cap.
  if (bound_missing()) a.no_bound_clock = a.clock + 1;
  for (size_t i = 0; i < a.num_live_writes; i++) {
    uint32_t id = a.live_writes[i];
    request_t *r = &a.requests[id];
    if (!r->live) continue;
    a.live_writes[kept++] = id;
    if (r->reported || r->cols_open == 0 || exempt(r->accept_clock)) continue;
    uint64_t now = a.count[r->pc][2];
    if (now < count_at(r->pc, r->accept_clock) + a.age_cap) continue;
    uint64_t accept = accept_bound(id);
    if (exempt(accept)) continue;
    uint64_t wait = now > count_at(r->pc, accept) ? now - count_at(r->pc, accept) : 0;
    if (wait >= a.age_cap) {
      char columns[256] = "";
      size_t used = 0;
      r->reported = 1;
      for (int col = 0; col < COLS; col++) {
        int pc;
        uint32_t key;
        decode(r->block + (uint32_t)(col * COL_BYTES), &pc, &key);
        column_t *c = column_get(key, 0);
        if (!c) continue;
        for (size_t i = 0; i < c->num_writes; i++) {
          if (c->writes[i].request != id) continue;
          char where[96];
          key_text(key, where, sizeof(where));
          used += (size_t)snprintf(columns + used, sizeof(columns) - used,
                                   "; %s waits behind %zu older chunks, %llu WRs to it, the last in clock %llu", where,
                                   i, (unsigned long long)c->wr_count, (unsigned long long)c->last_wr);
          if (used >= sizeof(columns)) used = sizeof(columns) - 1;
        }
      }
      report("write chunk at %08x on PC%d handshaked in clock %llu, accepted in clock %llu at the earliest, still "
             "waits after %llu counted clocks, cap %u%s",
             r->block, r->pc, (unsigned long long)r->start_clock, (unsigned long long)accept,
             (unsigned long long)wait, a.age_cap, columns);
    }
  }
  a.num_live_writes = kept;

  // RD records older than every waiting read serve nothing, and open WRs past the cap are settled
  if ((a.clock & 4095u) == 0)
    for (size_t i = 0; i < a.num_columns; i++) {
      prune_reads(&a.columns[i]);
      column_settle_old(&a.columns[i]);
    }
}

// RESULTS
const char *rsd_age_message(void) {
  if (a.next_message == a.num_messages) {
    for (size_t i = 0; i < a.num_messages; i++) free(a.messages[i]);
    a.num_messages = a.next_message = 0;
    return "";
  }
  snprintf(a.text, sizeof(a.text), "%s", a.messages[a.next_message++]);
  return a.text;
}

long long rsd_age_wait_max(int pc, int write) { return (long long)a.wait_max[pc & 1][write & 1]; }
long long rsd_age_served(int pc, int write) { return (long long)a.served[pc & 1][write & 1]; }
long long rsd_age_by_copy(int pc) { return (long long)a.by_copy[pc & 1]; }
long long rsd_age_free_order(int pc) { return (long long)a.free_order[pc & 1]; }
long long rsd_age_exempted(void) { return (long long)a.exempted; }
int rsd_age_cap(void) { return (int)a.age_cap; }
long long rsd_age_service_time(void) {
  if (a.service_stale) service_work();
  return (long long)a.service_time;
}
long long rsd_age_window_chunk(void) {
  if (a.service_stale) service_work();
  return (long long)a.window_chunk;
}

const char *rsd_age_bound_note(void) {
  snprintf(a.text, sizeof(a.text), "%s", a.bound_note);
  a.bound_note[0] = 0;
  return a.text;
}

long long rsd_age_no_bound_clocks(void) { return (long long)a.no_bound_clocks; }
long long rsd_age_bound_reads(void) { return (long long)a.bound_reads; }

long long rsd_age_stall(int pc) {
  stall_fold();
  return (long long)a.stall[pc & 1];
}
