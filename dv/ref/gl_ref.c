// Transaction-level reference model and scoreboard of the L1 data cache, called over DPI.
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// SIZES
#define LINE_BYTES 64
#define MAX_LINES 4096
#define MAX_VERSIONS 256
#define MAX_ERRFILLS 16
#define MAX_AGENTS 8
#define NUM_IDS 128
#define MAX_KEYS 256
#define MAX_OPEN 32
// A Comp taken as a grant error has no beats to count from, so loads and atomics may get ERROR
// from it for requests up to this long after the grant.
#define ERR_SLACK 32
#define MAX_DROPPABLE 64

// LINE STATES, as gl_moesi_e
enum { ST_I = 0, ST_S = 1, ST_E = 2, ST_O = 3, ST_M = 4 };

// LOAD STATUS, as gl_status_e
enum { LD_OK = 0, LD_RETRY = 1, LD_ERROR = 2 };

// MESSAGE CLASSES
enum { MSG_READ_DATA = 0, MSG_READ_ACK, MSG_SNP_RESP, MSG_SNP_DATA, MSG_WB_DATA, MSG_KINDS };

static const char *msg_name[MSG_KINDS] = {"CompData", "CompAck", "SnpResp", "SnpData", "WbData"};

typedef struct {
  uint64_t start;
  uint8_t data[LINE_BYTES];
} version_t;

// A committed store of the core, in transfer order per line. It joins the line's coherence order
// when data leaving the cache shows it, as part of a new version.
#define ST_PENDING (-1)
#define ST_DROPPED (-2)
#define NOT_YET UINT64_MAX

// An atomic that writes (an AMO or an SC) sits in the same list at its request's place. Until
// its response it is open: an AMO computes its word from the bytes before it, an SC writes its
// operand, and both may still be missing from data that left the cache. The response turns it
// into a plain store of the value it wrote, or drops it.
enum { KIND_STORE = 0, KIND_AMO, KIND_SC };

typedef struct {
  uint64_t transfer;  // NOT_YET while the core still offers it
  int word;
  uint8_t mask;
  uint8_t data[8];
  int consumed;  // version that holds it, or ST_PENDING or ST_DROPPED
  int kind;
  int atomic;  // written by an atomic, never in the store buffer
  int op;
  int width;  // bytes, 4 or 8
  int lane;  // first byte in the word
  uint64_t operand;
  uint64_t visible;  // response cycle of an atomic, NOT_YET before it
  uint64_t old_seen;  // old word of an AMO in the data that first showed it
} store_t;

typedef struct {
  int used;
  uint64_t line;
  int num_versions;  // total ever written
  version_t versions[MAX_VERSIONS];
  int state[MAX_AGENTS];
  uint64_t err_fill[MAX_ERRFILLS];
  uint64_t err_last[MAX_ERRFILLS];  // last beat of each error fill, NOT_YET for a Comp
  int num_err_fill;
  store_t *stores;
  int num_stores;
  int cap_stores;
  int first_live;  // stores before it are consumed or dropped
  uint64_t drop_until;  // a fill error may have dropped stores that transferred before it
} line_t;

// LOAD QUEUE VIEW
enum { LQ_FREE = 0, LQ_INFLIGHT, LQ_CANCELLED };

typedef struct {
  int state;
  int port;
  uint64_t line;
  int offset;
  int size;
  int sign;
  int misaligned;
  uint64_t issue;
} load_t;

typedef struct {
  int expected;  // closes still owed
  int key;
  uint64_t opened;
  uint64_t ready;  // cycle from which a close is legal
} open_t;

typedef struct {
  int num;
  open_t entry[MAX_OPEN];
} open_list_t;

static line_t *lines;
static load_t loads[NUM_IDS];
static open_list_t opens[MSG_KINDS][MAX_KEYS];
static int num_agents;
static int verbose;
static long errors;
static long checked_loads;
static long checked_states;
static long checked_stores;
static long performed_stores;
static long dropped_stores;
static uint64_t performed_before;  // every store that transferred before this cycle is performed

// A store that transfers fill_error_bound cycles or more after the last beat of an error fill of
// its line is performed, and a load whose request transfers that late gets no ERROR from the
// fill. An atomic whose request transfers fill_error_lead cycles before that beat, or later, gets
// no ERROR from it.
static uint64_t fill_error_bound;
static uint64_t fill_error_lead;

static void fail(uint64_t cycle, const char *fmt, ...) __attribute__((format(printf, 2, 3)));

static void fail(uint64_t cycle, const char *fmt, ...) {
  va_list args;
  errors++;
  if (errors > 50) return;
  fprintf(stdout, "[ref] ERROR cycle %llu: ", (unsigned long long)cycle);
  va_start(args, fmt);
  vfprintf(stdout, fmt, args);
  va_end(args);
  fprintf(stdout, "\n");
  fflush(stdout);
}

// LINE TABLE
static line_t *find_line(uint64_t line, int create) {
  uint64_t hash = (line * 0x9E3779B97F4A7C15ull) >> 52;
  for (int probe = 0; probe < MAX_LINES; probe++) {
    line_t *entry = &lines[(hash + probe) % MAX_LINES];
    if (entry->used && entry->line == line) return entry;
    if (!entry->used) {
      if (!create) return NULL;
      memset(entry, 0, sizeof(*entry));
      entry->used = 1;
      entry->line = line;
      return entry;
    }
  }
  fprintf(stdout, "[ref] FATAL line table full\n");
  exit(2);
}

static void unpack_line(const svBitVecVal *bits, uint8_t *bytes) {
  for (int i = 0; i < LINE_BYTES; i++) bytes[i] = (uint8_t)(bits[i / 4] >> (8 * (i % 4)));
}

static uint64_t extract(const uint8_t *bytes, int offset, int size, int sign) {
  int count = 1 << size;
  uint64_t value = 0;
  for (int i = 0; i < count && offset + i < LINE_BYTES; i++)
    value |= (uint64_t)bytes[offset + i] << (8 * i);
  if (sign && count < 8 && (value >> (8 * count - 1)) & 1) value |= ~0ull << (8 * count);
  return value;
}

static void atomics_init(void);

// ENTRY POINTS
void gl_ref_init(int agents, int verbosity) {
  num_agents = agents;
  verbose = verbosity;
  if (num_agents > MAX_AGENTS) num_agents = MAX_AGENTS;
  for (int i = 0; lines && i < MAX_LINES; i++) free(lines[i].stores);
  free(lines);
  lines = (line_t *)calloc(MAX_LINES, sizeof(line_t));
  memset(loads, 0, sizeof(loads));
  memset(opens, 0, sizeof(opens));
  errors = 0;
  performed_before = 0;
  fill_error_bound = 0;
  fill_error_lead = 0;
  atomics_init();
}

void gl_ref_fill_error_bound(int cycles, int atomic_lead) {
  fill_error_bound = (uint64_t)cycles;
  fill_error_lead = (uint64_t)atomic_lead;
}

// a new value of the line in its coherence order
void gl_ref_version(int64_t line, const svBitVecVal *data, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 1);
  version_t *slot = &entry->versions[entry->num_versions % MAX_VERSIONS];
  slot->start = (uint64_t)cycle;
  unpack_line(data, slot->data);
  entry->num_versions++;
}

// a holder's copy must equal the latest value
int gl_ref_check_copy(int agent, int64_t line, const svBitVecVal *data, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 0);
  uint8_t bytes[LINE_BYTES];
  if (!entry || entry->num_versions == 0) {
    fail(cycle, "agent %d holds line %llx that has no value", agent, (unsigned long long)line);
    return 1;
  }
  unpack_line(data, bytes);
  if (memcmp(bytes, entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data, LINE_BYTES)) {
    fail(cycle, "agent %d copy of line %llx is not the latest value", agent,
         (unsigned long long)line);
    return 1;
  }
  return 0;
}

// single writer or many readers, one owner at most
void gl_ref_state(int agent, int64_t line, int state, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 1);
  int writers = 0, owners = 0, holders = 0;
  entry->state[agent] = state;
  checked_states++;
  for (int a = 0; a < num_agents; a++) {
    int s = entry->state[a];
    if (s != ST_I) holders++;
    if (s == ST_E || s == ST_M) writers++;
    if (s == ST_O) owners++;
  }
  if (writers > 1 || (writers == 1 && holders > 1) || owners > 1) {
    char text[64];
    int pos = 0;
    for (int a = 0; a < num_agents; a++) pos += snprintf(text + pos, sizeof(text) - pos, "%c", "ISEOM"[entry->state[a] % 5]);
    fail(cycle, "line %llx breaks single writer, agent states %s (agent 0 is the cache)",
         (unsigned long long)line, text);
  }
}

// an error fill for the line was sent to the cache
void gl_ref_error_fill(int64_t line, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 1);
  entry->err_fill[entry->num_err_fill % MAX_ERRFILLS] = (uint64_t)cycle;
  entry->err_last[entry->num_err_fill % MAX_ERRFILLS] = NOT_YET;
  entry->num_err_fill++;
}

// CORE STORES
static uint64_t get_bytes(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count; i++) value |= (uint64_t)bytes[i] << (8 * i);
  return value;
}

static void put_bytes(uint8_t *bytes, int count, uint64_t value) {
  for (int i = 0; i < count; i++) bytes[i] = (uint8_t)(value >> (8 * i));
}

// ATOMIC OPERATIONS, as gl_amo_op_e
enum {
  AMO_LR = 0,
  AMO_SC,
  AMO_SWAP,
  AMO_ADD,
  AMO_AND,
  AMO_OR,
  AMO_XOR,
  AMO_MIN,
  AMO_MAX,
  AMO_MINU,
  AMO_MAXU,
  AMO_CBO_CLEAN,
  AMO_CBO_INVAL,
  AMO_CBO_FLUSH
};

static uint64_t amo_compute(int op, int width, uint64_t old, uint64_t operand) {
  uint64_t mask = width == 8 ? ~0ull : 0xffffffffull;
  int64_t old_signed, operand_signed;
  uint64_t result;
  old &= mask;
  operand &= mask;
  old_signed = width == 8 ? (int64_t)old : (int64_t)(int32_t)(uint32_t)old;
  operand_signed = width == 8 ? (int64_t)operand : (int64_t)(int32_t)(uint32_t)operand;
  switch (op) {
    case AMO_SWAP: result = operand; break;
    case AMO_ADD: result = old + operand; break;
    case AMO_AND: result = old & operand; break;
    case AMO_OR: result = old | operand; break;
    case AMO_XOR: result = old ^ operand; break;
    case AMO_MIN: result = old_signed < operand_signed ? old : operand; break;
    case AMO_MAX: result = old_signed > operand_signed ? old : operand; break;
    case AMO_MINU: result = old < operand ? old : operand; break;
    case AMO_MAXU: result = old > operand ? old : operand; break;
    default: result = operand; break;
  }
  return result & mask;
}

static void apply_store(uint8_t *bytes, const store_t *store) {
  if (store->kind != KIND_STORE) {
    uint8_t *at = bytes + store->word * 8 + store->lane;
    uint64_t value = store->operand;
    if (store->kind == KIND_AMO)
      value = amo_compute(store->op, store->width, get_bytes(at, store->width), store->operand);
    put_bytes(at, store->width, value);
    return;
  }
  for (int b = 0; b < 8; b++)
    if ((store->mask >> b) & 1) bytes[store->word * 8 + b] = store->data[b];
}

static int store_live(const store_t *store) { return store->consumed == ST_PENDING; }

static void describe_diff(uint64_t cycle, const uint8_t *expected, const uint8_t *seen) {
  int shown = 0;
  for (int i = 0; i < LINE_BYTES && shown < 4; i++) {
    if (expected[i] == seen[i]) continue;
    fail(cycle, "  byte %d: expected %02x with every store applied, seen %02x", i, expected[i],
         seen[i]);
    shown++;
  }
}

// The store is registered when the core first offers it, so that new data of any writer can
// avoid its bytes. Its transfer cycle follows.
int gl_ref_st_offer(int64_t line, int word, int mask, int64_t data) {
  line_t *entry = find_line((uint64_t)line, 1);
  store_t *store;
  if (entry->num_stores == entry->cap_stores) {
    entry->cap_stores = entry->cap_stores ? 2 * entry->cap_stores : 64;
    entry->stores = (store_t *)realloc(entry->stores, entry->cap_stores * sizeof(store_t));
  }
  store = &entry->stores[entry->num_stores];
  store->transfer = NOT_YET;
  store->word = word & 7;
  store->mask = (uint8_t)mask;
  for (int b = 0; b < 8; b++) store->data[b] = (uint8_t)((uint64_t)data >> (8 * b));
  store->consumed = ST_PENDING;
  store->kind = KIND_STORE;
  store->atomic = 0;
  store->visible = NOT_YET;
  return entry->num_stores++;
}

void gl_ref_st_transfer(int64_t line, int index, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 0);
  if (!entry || index >= entry->num_stores) {
    fail(cycle, "store %d of line %llx transferred but never offered", index,
         (unsigned long long)line);
    return;
  }
  entry->stores[index].transfer = (uint64_t)cycle;
  checked_stores++;
}

// sb_empty_o was high in this cycle
void gl_ref_st_empty(int64_t cycle) { performed_before = (uint64_t)cycle; }

// Bytes for a new write to one word of the line. Each byte is moved off the latest value and off
// every live store of the core, so every prefix of the live stores gives a different line and a
// data observation names exactly one prefix.
int64_t gl_ref_fresh(int64_t line, int word, int64_t value) {
  line_t *entry = find_line((uint64_t)line, 1);
  uint64_t result = (uint64_t)value;
  word &= 7;
  for (int b = 0; b < 8; b++) {
    uint8_t byte = (uint8_t)(result >> (8 * b));
    for (int tries = 0; tries < 256; tries++) {
      int clash = 0;
      if (entry->num_versions)
        clash = entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data[word * 8 + b] == byte;
      for (int i = entry->first_live; !clash && i < entry->num_stores; i++) {
        store_t *store = &entry->stores[i];
        if (store_live(store) && store->word == word && ((store->mask >> b) & 1) &&
            store->data[b] == byte)
          clash = 1;
      }
      if (!clash) break;
      byte++;
    }
    result = (result & ~(0xffull << (8 * b))) | ((uint64_t)byte << (8 * b));
  }
  return (int64_t)result;
}

static void advance_live(line_t *entry) {
  while (entry->first_live < entry->num_stores &&
         !store_live(&entry->stores[entry->first_live]))
    entry->first_live++;
}

// FILL ERRORS
// A CompData with the error flag drops the store buffer entry that waits on it, which holds the
// oldest live stores of its line, and stores merge into it until the drop, which comes less than
// fill_error_bound cycles after the last beat. Entry bounds do not show at the ports, so any
// prefix of the line's live stores that transferred before drop_until may be gone. Later data, a clean departure, an atomic, a CBO or a flush-all tells how many,
// and until then a load may see them or not.
static int droppable(line_t *entry, int *index) {
  int count = 0;
  if (entry->drop_until == 0) return 0;
  for (int i = entry->first_live; i < entry->num_stores && count < MAX_DROPPABLE; i++) {
    store_t *store = &entry->stores[i];
    if (!store_live(store)) continue;
    if (store->atomic || store->transfer == NOT_YET || store->transfer >= entry->drop_until) break;
    index[count++] = i;
  }
  return count;
}

// Marks the first ones as dropped for a trial, and the rest as live. Nothing else may change the
// line until the trial ends with a count of 0 or the drop is taken.
static void hide_dropped(line_t *entry, const int *index, int count, int hidden) {
  for (int i = 0; i < count; i++)
    entry->stores[index[i]].consumed = i < hidden ? ST_DROPPED : ST_PENDING;
}

static void take_drop(line_t *entry, const int *index, int count, int dropped) {
  hide_dropped(entry, index, count, dropped);
  dropped_stores += dropped;
  advance_live(entry);
}

// position of a store among the droppable ones, -1 if it is not one
static int drop_position(const int *index, int count, int store) {
  for (int i = 0; i < count; i++)
    if (index[i] == store) return i;
  return -1;
}

// ATOMIC IN FLIGHT
// The core has one atomic open at a time. An AMO left out of data that left the cache while it
// would not have changed the line is ambiguous until its response says which value it read.
typedef struct {
  int open;
  int id;
  int op;
  int width;
  int misaligned;
  int bad_op;
  uint64_t line;
  int offset;
  uint64_t req;
  int index;  // its entry in the line's store list, -1 for none
  int mark;  // stores of the line listed before it
  int amb_valid;
  int amb_version;
  uint64_t amb_old;
  int included_amb;  // shown in data that would also match without it
  int sc_skipped;  // data left with later stores but without this SC
} atomic_t;

static atomic_t atom;

static int open_atomic(const store_t *store) {
  return store->atomic && store->kind != KIND_STORE && store_live(store);
}

// a store the data must show, performed as sb_empty_o or an atomic's response said
static int store_must(const store_t *store, uint64_t sb_mark, uint64_t atomic_mark) {
  if (store->atomic) return store->kind == KIND_STORE && store->visible < atomic_mark;
  return store->transfer < sb_mark;
}

// The match of data that left the cache against the line's live stores, before any of it is
// taken into the model.
typedef struct {
  int live[MAX_VERSIONS * 4];
  int num_live;
  int must;
  int open_pos;
  int with_after;
  int match_skip;
  int chosen;
  int include_open;
  int via_skip;  // matched only with the open atomic left out
  int skipped_amo;  // holds a store after an open AMO but not the AMO
  uint64_t open_old;
} data_match_t;

static void match_data(line_t *entry, const uint8_t *seen, uint64_t now, uint64_t sb_mark,
                       uint64_t atomic_mark, data_match_t *m) {
  uint8_t candidate[LINE_BYTES];
  const uint8_t *latest = entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data;
  int match_with = -1;
  memset(m, 0, sizeof(*m));
  m->open_pos = -1;
  m->with_after = -1;
  m->match_skip = -1;
  m->chosen = -1;
  for (int i = entry->first_live; i < entry->num_stores && m->num_live < MAX_VERSIONS * 4; i++) {
    store_t *store = &entry->stores[i];
    if (!store_live(store) || store->transfer == NOT_YET || store->transfer >= now) continue;
    if (open_atomic(store)) m->open_pos = m->num_live;
    m->live[m->num_live++] = i;
    if (store_must(store, sb_mark, atomic_mark)) m->must = m->num_live;
  }

  // every prefix, and with an open atomic every prefix that passes over it
  memcpy(candidate, latest, LINE_BYTES);
  for (int k = 0; k <= m->num_live; k++) {
    if (k > 0) {
      store_t *store = &entry->stores[m->live[k - 1]];
      if (k - 1 == m->open_pos)
        m->open_old = get_bytes(candidate + store->word * 8 + store->lane, store->width);
      apply_store(candidate, store);
    }
    if (memcmp(candidate, seen, LINE_BYTES)) continue;
    if (match_with < 0) match_with = k;
    if (m->open_pos >= 0 && k > m->open_pos && m->with_after < 0) m->with_after = k;
  }
  if (m->open_pos >= 0) {
    memcpy(candidate, latest, LINE_BYTES);
    for (int k = 0; k <= m->num_live; k++) {
      if (k > 0 && k - 1 != m->open_pos) apply_store(candidate, &entry->stores[m->live[k - 1]]);
      if (k >= m->open_pos + 2 && m->match_skip < 0 && !memcmp(candidate, seen, LINE_BYTES))
        m->match_skip = k;
    }
  }

  if (match_with >= 0 && (m->open_pos < 0 || match_with <= m->open_pos)) {
    m->chosen = match_with;
  } else if (match_with >= 0) {
    m->chosen = match_with;
    m->include_open = 1;
  } else if (m->match_skip >= 0) {
    m->chosen = m->match_skip;
    m->via_skip = 1;
    if (entry->stores[m->live[m->open_pos]].kind != KIND_SC) m->skipped_amo = 1;
  }
  if (m->chosen < 0) return;

  // An answered atomic that changed nothing on this prefix (a MIN that kept the old value, say)
  // is taken as shown, since it was performed before its response.
  memcpy(candidate, latest, LINE_BYTES);
  for (int k = 0; k < m->chosen; k++)
    if (k != m->open_pos || m->include_open) apply_store(candidate, &entry->stores[m->live[k]]);
  while (m->chosen < m->num_live && m->chosen != m->open_pos) {
    store_t *next = &entry->stores[m->live[m->chosen]];
    uint8_t extended[LINE_BYTES];
    if (!next->atomic || next->kind != KIND_STORE) break;
    memcpy(extended, candidate, LINE_BYTES);
    apply_store(extended, next);
    if (memcmp(extended, candidate, LINE_BYTES)) break;
    m->chosen++;
  }
}

static int match_ok(const data_match_t *m) {
  return m->chosen >= 0 && m->chosen >= m->must && !m->skipped_amo;
}

// Data that left the cache (SnpData or WbData). It must be the latest value with a prefix of the
// transferred live stores applied, and that prefix must hold every store known to be performed.
// An open atomic may be left out of the prefix. A WbData of a WriteClean may be older than the
// line, so its performed stores are those of the WbGo's cycle. Stores that a fill error may
// have dropped are tried as dropped, fewest first.
static int cache_data(int64_t line, const svBitVecVal *data, int64_t cycle, uint64_t sb_mark,
                      uint64_t atomic_mark) {
  line_t *entry = find_line((uint64_t)line, 0);
  uint8_t seen[LINE_BYTES], candidate[LINE_BYTES];
  int dropping[MAX_DROPPABLE];
  int num_droppable, dropped = 0;
  uint64_t now = (uint64_t)cycle;
  const uint8_t *latest;
  data_match_t m;
  if (!entry || entry->num_versions == 0) {
    fail(cycle, "cache sent data of line %llx that has no value", (unsigned long long)line);
    return 1;
  }
  unpack_line(data, seen);
  latest = entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data;
  num_droppable = droppable(entry, dropping);
  for (int d = 0; d <= num_droppable; d++) {
    hide_dropped(entry, dropping, num_droppable, d);
    match_data(entry, seen, now, sb_mark, atomic_mark, &m);
    if (match_ok(&m)) {
      dropped = d;
      break;
    }
  }
  hide_dropped(entry, dropping, num_droppable, dropped);
  match_data(entry, seen, now, sb_mark, atomic_mark, &m);

  if (m.chosen >= 0 && m.include_open && m.match_skip >= 0) atom.included_amb = 1;
  if (m.via_skip) {
    if (m.skipped_amo)
      fail(cycle,
           "data of line %llx from the cache holds a store that transferred after an open AMO "
           "but not the AMO",
           (unsigned long long)line);
    else
      atom.sc_skipped = 1;
  }
  if (m.chosen < 0) {
    fail(cycle,
         "data of line %llx from the cache is the latest value with no prefix of its %d live "
         "stores applied",
         (unsigned long long)line, m.num_live);
    memcpy(candidate, latest, LINE_BYTES);
    for (int k = 0; k < m.num_live; k++) apply_store(candidate, &entry->stores[m.live[k]]);
    describe_diff(cycle, candidate, seen);
    gl_ref_version(line, data, cycle);
    return 1;
  }
  if (m.open_pos >= 0 && !m.include_open && m.chosen == m.open_pos &&
      m.with_after == m.open_pos + 1) {
    atom.amb_valid = 1;
    atom.amb_old = m.open_old;
    atom.amb_version = -1;
  }
  if (m.chosen < m.must) {
    store_t *store = &entry->stores[m.live[m.chosen]];
    fail(cycle,
         "data of line %llx from the cache lacks the %s to word %d mask %02x transferred at "
         "cycle %llu, although it was performed (%d of %d stores seen)",
         (unsigned long long)line, store->atomic ? "atomic" : "store", store->word, store->mask,
         (unsigned long long)store->transfer, m.chosen, m.must);
  }
  if (m.chosen > 0 || memcmp(seen, latest, LINE_BYTES)) {
    gl_ref_version(line, data, cycle);
    for (int k = 0; k < m.chosen; k++) {
      if (k == m.open_pos && !m.include_open) continue;
      entry->stores[m.live[k]].consumed = entry->num_versions - 1;
      if (k == m.open_pos) entry->stores[m.live[k]].old_seen = m.open_old;
      performed_stores++;
    }
  }

  // A store that shows settles the drop, since its entry was never dropped.
  dropped_stores += dropped;
  if (m.chosen > 0) entry->drop_until = 0;
  advance_live(entry);
  if (atom.amb_valid && atom.amb_version < 0) atom.amb_version = entry->num_versions - 1;
  return m.chosen < m.must;
}

int gl_ref_cache_data(int64_t line, const svBitVecVal *data, int64_t cycle) {
  return cache_data(line, data, cycle, performed_before, (uint64_t)cycle);
}

int gl_ref_cache_data_since(int64_t line, const svBitVecVal *data, int64_t cycle,
                            int64_t sb_mark, int64_t since) {
  return cache_data(line, data, cycle, (uint64_t)sb_mark, (uint64_t)since);
}

// the mark of performed stores now, for data that may leave later with older contents
int64_t gl_ref_performed_mark(void) { return (int64_t)performed_before; }

// The cache gave the line up without data (Evict, or a snoop answered without data). No store
// known to be performed may be left behind.
// A performed store that a fill error may have dropped was dropped.
int gl_ref_cache_clean(int64_t line, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 0);
  int dropping[MAX_DROPPABLE];
  int num_droppable, dropped = 0;
  if (!entry) return 0;
  num_droppable = droppable(entry, dropping);
  for (int i = entry->first_live; i < entry->num_stores; i++) {
    store_t *store = &entry->stores[i];
    int position = drop_position(dropping, num_droppable, i);
    if (store_live(store) && store_must(store, performed_before, (uint64_t)cycle) &&
        position >= 0) {
      dropped = position + 1;
    } else if (store_live(store) && store_must(store, performed_before, (uint64_t)cycle)) {
      take_drop(entry, dropping, num_droppable, dropped);
      fail(cycle,
           "line %llx left the cache without data, but its %s to word %d mask %02x "
           "transferred at cycle %llu was performed (sb_empty_o high at cycle %llu)",
           (unsigned long long)line, store->atomic ? "atomic" : "store", store->word,
           store->mask, (unsigned long long)store->transfer,
           (unsigned long long)performed_before);
      return 1;
    }
  }
  take_drop(entry, dropping, num_droppable, dropped);
  return 0;
}

static void drop_stores(line_t *entry, uint64_t before) {
  for (int i = entry->first_live; i < entry->num_stores; i++) {
    store_t *store = &entry->stores[i];
    if (store_live(store) && !open_atomic(store) && store->transfer != NOT_YET &&
        store->transfer < before) {
      store->consumed = ST_DROPPED;
      dropped_stores++;
    }
  }
  advance_live(entry);
}

// A beat of an error fill for the line, from its first flagged beat on. The fill may drop the
// stores waiting on it, and each beat moves the end of its window.
void gl_ref_st_drop_line(int64_t line, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 1);
  uint64_t until = (uint64_t)cycle + fill_error_bound;
  int last = (entry->num_err_fill - 1) % MAX_ERRFILLS;
  if (until > entry->drop_until) entry->drop_until = until;
  if (entry->num_err_fill > 0 && entry->err_fill[last] <= (uint64_t)cycle)
    entry->err_last[last] = (uint64_t)cycle;
}

// reset of the cache: every store not yet seen in data is lost
void gl_ref_st_reset(int64_t cycle) {
  for (int i = 0; i < MAX_LINES; i++) {
    if (!lines[i].used) continue;
    drop_stores(&lines[i], (uint64_t)cycle + 1);
    lines[i].drop_until = 0;
  }
  performed_before = 0;
}

// the load's bytes all lie in live stores, so the store buffer may answer it without the line
int gl_ref_st_covers(int id, int64_t cycle) {
  load_t *load = &loads[id & (NUM_IDS - 1)];
  line_t *entry = find_line(load->line, 0);
  uint8_t covered[LINE_BYTES] = {0};
  if (!entry) return 0;
  for (int i = entry->first_live; i < entry->num_stores; i++) {
    store_t *store = &entry->stores[i];
    if (!store_live(store) || store->atomic || store->transfer > (uint64_t)cycle) continue;
    for (int b = 0; b < 8; b++)
      if ((store->mask >> b) & 1) covered[store->word * 8 + b] = 1;
  }
  for (int i = 0; i < (1 << load->size); i++)
    if (load->offset + i >= LINE_BYTES || !covered[load->offset + i]) return 0;
  return 1;
}

// Stores that transferred and never showed up in data leaving the cache. One that a fill error
// may have dropped was dropped, since every line has left the cache by now.
static int lost_stores(uint64_t cycle) {
  int lost = 0;
  for (int i = 0; i < MAX_LINES; i++) {
    line_t *entry = &lines[i];
    int dropping[MAX_DROPPABLE];
    int num_droppable;
    if (!entry->used) continue;
    num_droppable = droppable(entry, dropping);
    take_drop(entry, dropping, num_droppable, num_droppable);
    for (int s = entry->first_live; s < entry->num_stores; s++) {
      store_t *store = &entry->stores[s];
      if (!store_live(store) || store->transfer == NOT_YET || open_atomic(store)) continue;
      if (lost++ < 10)
        fail(cycle, "%s to line %llx word %d mask %02x transferred at cycle %llu was lost",
             store->atomic ? "atomic write" : "store", (unsigned long long)entry->line,
             store->word, store->mask, (unsigned long long)store->transfer);
    }
  }
  return lost;
}

// LOADS
void gl_ref_ld_issue(int port, int id, int64_t line, int offset, int size, int sign, int cancel,
                     int64_t cycle) {
  load_t *load = &loads[id & (NUM_IDS - 1)];
  if (load->state == LQ_INFLIGHT)
    fail(cycle, "load id %d issued while already in flight", id);
  load->state = cancel ? LQ_CANCELLED : LQ_INFLIGHT;
  load->port = port;
  load->line = (uint64_t)line;
  load->offset = offset;
  load->size = size;
  load->sign = sign;
  load->misaligned = (offset & ((1 << size) - 1)) != 0;
  load->issue = (uint64_t)cycle;
}

static int younger(int a, int b) {
  int wa = (a >> 6) & 1, wb = (b >> 6) & 1;
  if (wa == wb) return (a & 63) > (b & 63);
  return (a & 63) < (b & 63);
}

void gl_ref_ld_kill(int id, int every_younger, int64_t cycle) {
  (void)cycle;
  for (int i = 0; i < NUM_IDS; i++) {
    if (loads[i].state == LQ_FREE) continue;
    if (i == id || (every_younger && younger(i, id))) loads[i].state = LQ_FREE;
  }
}

// a cancelled load has left the cache once its PA beat is gone and the tb says so
void gl_ref_ld_forget(int id) { loads[id & (NUM_IDS - 1)].state = LQ_FREE; }

void gl_ref_ld_reset(int64_t cycle) {
  (void)cycle;
  for (int i = 0; i < NUM_IDS; i++) loads[i].state = LQ_FREE;
}

// A store the load must see: a store that transferred before the load's request, or an atomic
// answered before it.
static int store_required(const store_t *store, uint64_t issue) {
  if (store->atomic) return store->visible != NOT_YET && store->visible < issue;
  return store->transfer < issue;
}

// Any value current somewhere in [issue, response] is legal, seen through the core's own stores.
// The required stores are always seen, and any prefix of the others that transferred by the
// response may be. Returns 1 on a match, 0 for none and -1 when the history is too short.
static int load_sees(line_t *entry, const load_t *load, uint64_t now, uint64_t value, int skip) {
  int newest = entry->num_versions - 1;
  int oldest = entry->num_versions > MAX_VERSIONS ? entry->num_versions - MAX_VERSIONS : 0;
  for (int v = newest; v >= oldest; v--) {
    version_t *version = &entry->versions[v % MAX_VERSIONS];
    uint64_t end = (v == newest) ? UINT64_MAX : entry->versions[(v + 1) % MAX_VERSIONS].start;
    uint8_t bytes[LINE_BYTES];
    if (version->start > now) continue;
    if (end <= load->issue) break;
    memcpy(bytes, version->data, LINE_BYTES);
    for (int i = 0; i < entry->num_stores; i++) {
      store_t *store = &entry->stores[i];
      if (store->consumed == ST_DROPPED || !store_required(store, load->issue)) continue;
      if (store->consumed == ST_PENDING || store->consumed > v) apply_store(bytes, store);
    }
    for (int i = 0;; i++) {
      store_t *store = NULL;
      if (extract(bytes, load->offset, load->size, load->sign) == value) return 1;
      for (; i < entry->num_stores; i++) {
        store_t *next = &entry->stores[i];
        if (i == skip || next->consumed == ST_DROPPED || store_required(next, load->issue) ||
            next->transfer > now)
          continue;
        if (next->consumed == ST_PENDING || next->consumed > v) {
          store = next;
          break;
        }
      }
      if (!store) break;
      apply_store(bytes, store);
    }
    if (v == oldest && entry->num_versions > MAX_VERSIONS && end > load->issue) return -1;
  }
  return 0;
}

int gl_ref_ld_rsp(int port, int id, int status, int64_t value, int64_t cycle) {
  load_t *load = &loads[id & (NUM_IDS - 1)];
  line_t *entry;
  uint64_t now = (uint64_t)cycle;
  if (load->state == LQ_FREE) {
    fail(cycle, "port %d response for load id %d that is not in flight (killed, answered or never issued)", port, id);
    return 1;
  }
  if (load->state == LQ_CANCELLED) {
    fail(cycle, "port %d response for load id %d whose PA beat was a cancel", port, id);
    load->state = LQ_FREE;
    return 1;
  }
  if (load->port != port) {
    fail(cycle, "load id %d issued on port %d answered on port %d", id, load->port, port);
  }
  load->state = LQ_FREE;
  if (status == LD_RETRY) return 0;
  if (load->misaligned) {
    if (status != LD_ERROR) {
      fail(cycle, "misaligned load id %d (offset %d size %d) got status %d, expected ERROR", id,
           load->offset, 1 << load->size, status);
      return 1;
    }
    return 0;
  }
  entry = find_line(load->line, 0);
  if (status == LD_ERROR) {
    int ok = 0;
    uint64_t late_beat = NOT_YET;
    for (int i = 0; entry && i < entry->num_err_fill && i < MAX_ERRFILLS; i++) {
      uint64_t last = entry->err_last[i];
      uint64_t until = last == NOT_YET ? entry->err_fill[i] + ERR_SLACK + 1 : last + fill_error_bound;
      if (entry->err_fill[i] > now) continue;
      if (load->issue < until) ok = 1;
      else if (last != NOT_YET) late_beat = last;
    }
    if (!ok && late_beat != NOT_YET) {
      fail(cycle,
           "load id %d to line %llx got ERROR, but its request transferred at cycle %llu, %llu "
           "cycles after the last beat of the line's error fill (bound %llu)",
           id, (unsigned long long)load->line, (unsigned long long)load->issue,
           (unsigned long long)(load->issue - late_beat), (unsigned long long)fill_error_bound);
      return 1;
    }
    if (!ok) {
      fail(cycle, "load id %d to line %llx got ERROR without an error fill in its lifetime", id,
           (unsigned long long)load->line);
      return 1;
    }
    return 0;
  }
  if (status != LD_OK) {
    fail(cycle, "load id %d got undefined status %d", id, status);
    return 1;
  }
  if (!entry || entry->num_versions == 0) {
    fail(cycle, "load id %d to line %llx that has no value", id, (unsigned long long)load->line);
    return 1;
  }
  checked_loads++;

  // An atomic not yet answered when the load was issued may be seen or not, independently of
  // the stores after it, because those may reach the load from the store buffer. Stores that a
  // fill error may have dropped may be missing, though a load answered before the drop still
  // sees them, so a load settles nothing.
  {
    int skip = -1;
    int result = 0;
    int dropping[MAX_DROPPABLE];
    int num_droppable = droppable(entry, dropping);
    uint8_t latest[LINE_BYTES];
    memcpy(latest, entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data, LINE_BYTES);
    for (int i = entry->first_live; i < entry->num_stores; i++) {
      store_t *store = &entry->stores[i];
      if (store_live(store) && store_required(store, load->issue)) apply_store(latest, store);
    }
    for (int i = entry->first_live; i < entry->num_stores; i++) {
      store_t *store = &entry->stores[i];
      if (store->atomic && store->consumed != ST_DROPPED && !store_required(store, load->issue) &&
          store->transfer <= now)
        skip = i;
    }
    for (int d = 0; d <= num_droppable && result == 0; d++) {
      hide_dropped(entry, dropping, num_droppable, d);
      result = load_sees(entry, load, now, (uint64_t)value, -1);
      if (result == 0 && skip >= 0) result = load_sees(entry, load, now, (uint64_t)value, skip);
    }
    hide_dropped(entry, dropping, num_droppable, 0);
    if (result == 1) {
      if (verbose > 1)
        printf("[ref] cycle %llu load id %d line %llx +%d ok %016llx\n", (unsigned long long)now,
               id, (unsigned long long)load->line, load->offset, (unsigned long long)value);
      return 0;
    }
    if (result < 0) {
      fail(cycle, "load id %d: line history too short to check", id);
      return 1;
    }
    fail(cycle,
         "load id %d port %d line %llx offset %d size %d sign %d returned %016llx, latest value "
         "%016llx (issued at cycle %llu)",
         id, port, (unsigned long long)load->line, load->offset, 1 << load->size, load->sign,
         (unsigned long long)value,
         (unsigned long long)extract(latest, load->offset, load->size, load->sign),
         (unsigned long long)load->issue);
    return 1;
  }
}

// MESSAGES: every open owes an exact number of closes, legal from the cycle after it is armed
void gl_ref_msg_open(int kind, int key, int count, int armed, int64_t cycle) {
  open_list_t *list = &opens[kind][key & (MAX_KEYS - 1)];
  if (list->num >= MAX_OPEN) {
    fail(cycle, "%s key %d: too many open", msg_name[kind], key);
    return;
  }
  list->entry[list->num].expected = count;
  list->entry[list->num].key = key;
  list->entry[list->num].opened = (uint64_t)cycle;
  list->entry[list->num].ready = armed ? (uint64_t)cycle : UINT64_MAX;
  list->num++;
}

void gl_ref_msg_arm(int kind, int key, int64_t cycle) {
  open_list_t *list = &opens[kind][key & (MAX_KEYS - 1)];
  for (int i = 0; i < list->num; i++)
    if (list->entry[i].ready == UINT64_MAX) {
      list->entry[i].ready = (uint64_t)cycle;
      return;
    }
  fail(cycle, "%s key %d armed with nothing open", msg_name[kind], key);
}

int gl_ref_msg_close(int kind, int key, int64_t cycle) {
  open_list_t *list = &opens[kind][key & (MAX_KEYS - 1)];
  for (int i = 0; i < list->num; i++) {
    if (list->entry[i].ready == UINT64_MAX || list->entry[i].ready >= (uint64_t)cycle) continue;
    if (--list->entry[i].expected == 0) {
      memmove(&list->entry[i], &list->entry[i + 1], (list->num - i - 1) * sizeof(open_t));
      list->num--;
    }
    return 0;
  }
  fail(cycle, "%s with key %d that nothing owes (duplicate, early or unexpected)", msg_name[kind],
       key);
  return 1;
}

// the link went down: everything owed by the cache is void
void gl_ref_msg_drop_all(void) { memset(opens, 0, sizeof(opens)); }

// ATOMICS AND CBOS
// The reservation keeps the events the testbench saw on its line from the LR's request on. An
// SC that must succeed and failed is held until the end of the test, because a replacement
// before the SC shows on REQ only later, as the line's Evict or WriteBack.
enum { EV_SNOOP_IN = 0, EV_SNOOP_DONE, EV_LEAVE, EV_FETCH, EV_FLUSH, EV_RESET };

#define MAX_EVENTS 256
#define MAX_HELD_FAILS 16

typedef struct {
  int kind;
  uint64_t cycle;
} event_t;

typedef struct {
  int valid;
  uint64_t line;
  uint64_t lr_req;
  uint64_t lr_rsp;  // NOT_YET until the LR is answered OK
  int hold;
  int num_events;
  event_t events[MAX_EVENTS];
} reservation_t;

typedef struct {
  uint64_t line;
  uint64_t lr_req;
  uint64_t sc_rsp;
  int id;
} held_fail_t;

static reservation_t resv;
static held_fail_t held_fails[MAX_HELD_FAILS];
static int num_held_fails;
static long atomics_checked;
static long sc_passed;
static long sc_failed;
static long sc_timing;  // SC outcomes that the events left open

static void atomics_init(void) {
  memset(&atom, 0, sizeof(atom));
  memset(&resv, 0, sizeof(resv));
  num_held_fails = 0;
}

static void held_fail_event(uint64_t line, int kind, uint64_t cycle) {
  for (int i = 0; i < num_held_fails; i++) {
    held_fail_t *held = &held_fails[i];
    if (held->line != line) continue;
    if (kind == EV_LEAVE && cycle > held->lr_req) {
      held_fails[i--] = held_fails[--num_held_fails];
    } else if (kind == EV_FETCH && cycle > held->sc_rsp) {
      fail(cycle,
           "SC id %d answered failure at cycle %llu with its reservation set and line %llx never "
           "taken, and the line is read again without having left",
           held->id, (unsigned long long)held->sc_rsp, (unsigned long long)line);
      held_fails[i--] = held_fails[--num_held_fails];
    }
  }
}

// an event on a line seen at the ports, or with line -1 an event of every line
void gl_ref_line_event(int64_t line, int kind, int64_t cycle) {
  if (line >= 0) held_fail_event((uint64_t)line, kind, (uint64_t)cycle);
  if (!resv.valid || (line >= 0 && (uint64_t)line != resv.line)) return;
  if (resv.num_events < MAX_EVENTS) {
    resv.events[resv.num_events].kind = kind;
    resv.events[resv.num_events].cycle = (uint64_t)cycle;
    resv.num_events++;
  }
}

static int event_in(int kind, uint64_t after, uint64_t before) {
  for (int i = 0; i < resv.num_events; i++)
    if (resv.events[i].kind == kind && resv.events[i].cycle > after &&
        resv.events[i].cycle < before)
      return 1;
  return 0;
}

void gl_ref_amo_request(int id, int op, int dword, int64_t pa, int64_t operand, int hold,
                        int64_t cycle) {
  atomic_t *a = &atom;
  line_t *entry;
  if (a->open) fail(cycle, "atomic id %d sent while atomic id %d is open", id, a->id);
  memset(a, 0, sizeof(*a));
  a->open = 1;
  a->id = id;
  a->op = op;
  a->width = dword ? 8 : 4;
  a->line = (uint64_t)pa >> 6;
  a->offset = (int)(pa & 63);
  a->req = (uint64_t)cycle;
  a->index = -1;
  a->bad_op = op > AMO_CBO_FLUSH;
  a->misaligned = op <= AMO_MAXU && (pa % a->width) != 0;
  entry = find_line(a->line, 1);
  a->mark = entry->num_stores;
  if (a->bad_op || a->misaligned) return;

  // reservation
  if (op == AMO_LR) {
    memset(&resv, 0, sizeof(resv));
    resv.valid = 1;
    resv.line = a->line;
    resv.lr_req = (uint64_t)cycle;
    resv.lr_rsp = NOT_YET;
    resv.hold = hold;
  }
  if (op >= AMO_CBO_CLEAN && resv.valid && resv.line == a->line) resv.valid = 0;

  // a write joins the line's store list at its request
  if (op == AMO_SC || (op >= AMO_SWAP && op <= AMO_MAXU)) {
    store_t *store;
    if (entry->num_stores == entry->cap_stores) {
      entry->cap_stores = entry->cap_stores ? 2 * entry->cap_stores : 64;
      entry->stores = (store_t *)realloc(entry->stores, entry->cap_stores * sizeof(store_t));
    }
    store = &entry->stores[entry->num_stores];
    memset(store, 0, sizeof(*store));
    store->transfer = (uint64_t)cycle;
    store->visible = NOT_YET;
    store->word = (a->offset >> 3) & 7;
    store->lane = a->offset & 7;
    store->width = a->width;
    store->op = op;
    store->operand = (uint64_t)operand & (a->width == 8 ? ~0ull : 0xffffffffull);
    store->kind = op == AMO_SC ? KIND_SC : KIND_AMO;
    store->atomic = 1;
    store->consumed = ST_PENDING;
    if (op == AMO_SC) {
      store->mask = (uint8_t)(((1u << a->width) - 1) << store->lane);
      for (int b = 0; b < a->width; b++) store->data[store->lane + b] = (uint8_t)(store->operand >> (8 * b));
    }
    a->index = entry->num_stores++;
  }
}

// the word an atomic reads from version v, with the stores listed before it
static uint64_t chain_word(line_t *entry, int v, const atomic_t *a) {
  uint8_t bytes[LINE_BYTES];
  memcpy(bytes, entry->versions[v % MAX_VERSIONS].data, LINE_BYTES);
  for (int i = 0; i < a->mark; i++) {
    store_t *store = &entry->stores[i];
    if (store->consumed == ST_DROPPED || store->transfer == NOT_YET || store->transfer >= a->req)
      continue;
    if (store->consumed == ST_PENDING || store->consumed > v) apply_store(bytes, store);
  }
  return get_bytes(bytes + a->offset, a->width);
}

static uint64_t widen(uint64_t old, int width) {
  return width == 8 ? old : (uint64_t)(int64_t)(int32_t)(uint32_t)old;
}

// An error fill by cycle `to` that may answer an atomic requested at `from`. When one came too
// late after the request, *late_beat gives its last beat.
static int error_fill_between(line_t *entry, uint64_t from, uint64_t to, uint64_t *late_beat) {
  *late_beat = NOT_YET;
  for (int i = 0; i < entry->num_err_fill && i < MAX_ERRFILLS; i++) {
    uint64_t last = entry->err_last[i];
    if (entry->err_fill[i] > to) continue;
    if (last == NOT_YET ? entry->err_fill[i] + ERR_SLACK >= from : from + fill_error_lead < last)
      return 1;
    if (last != NOT_YET) *late_beat = last;
  }
  return 0;
}

// an atomic's write, now known, stays as a plain store of what it wrote
static void settle_write(store_t *store, uint64_t value, uint64_t now) {
  store->kind = KIND_STORE;
  store->mask = (uint8_t)(((1u << store->width) - 1) << store->lane);
  memset(store->data, 0, sizeof(store->data));
  for (int b = 0; b < store->width; b++) store->data[store->lane + b] = (uint8_t)(value >> (8 * b));
  store->visible = now;
}

static int check_sc(atomic_t *a, line_t *entry, store_t *store, int success, uint64_t now) {
  const char *why = NULL;
  int must_pass = 0;
  if (!resv.valid || resv.line != a->line) why = "no reservation for its line";
  else if (resv.lr_rsp == NOT_YET) why = "its LR was not answered OK";
  else if (event_in(EV_SNOOP_DONE, resv.lr_rsp, a->req)) why = "a snoop of the line was answered between LR and SC";
  else if (event_in(EV_LEAVE, resv.lr_rsp, a->req)) why = "the line left between LR and SC";
  else if (event_in(EV_FETCH, resv.lr_rsp, a->req)) why = "the line was read again between LR and SC";
  else if (resv.hold == 0 && event_in(EV_SNOOP_IN, resv.lr_rsp, a->req)) why = "a snoop of the line arrived between LR and SC with LR_HOLD 0";
  else if (event_in(EV_RESET, resv.lr_req, now + 1)) why = "the cache was reset";
  else {
    for (int i = 0; i < resv.num_events; i++)
      if (resv.events[i].kind == EV_FLUSH && resv.events[i].cycle >= resv.lr_req &&
          resv.events[i].cycle + 3 < a->req)
        why = "a flush-all ran between LR and SC";
  }
  if (!why) {
    must_pass = 1;
    for (int i = 0; i < resv.num_events; i++) {
      event_t *event = &resv.events[i];
      if (event->cycle < resv.lr_req || event->cycle > now) continue;
      if (event->kind == EV_FETCH && event->cycle < resv.lr_rsp) continue;
      must_pass = 0;
    }
  }
  if (success) sc_passed++;
  else sc_failed++;
  if (why && success) {
    fail(now, "SC id %d to line %llx succeeded, but %s (LR at cycle %llu, SC at cycle %llu)",
         a->id, (unsigned long long)a->line, why, (unsigned long long)resv.lr_req,
         (unsigned long long)a->req);
    return 1;
  }
  if (!why && !must_pass) sc_timing++;
  if (must_pass && !success) {
    if (num_held_fails < MAX_HELD_FAILS) {
      held_fails[num_held_fails].line = a->line;
      held_fails[num_held_fails].lr_req = resv.lr_req;
      held_fails[num_held_fails].sc_rsp = now;
      held_fails[num_held_fails].id = a->id;
      num_held_fails++;
    }
  }
  if (success && a->sc_skipped) {
    fail(now, "SC id %d answered success, but data with later stores and without its write left the cache", a->id);
    return 1;
  }
  if (!success && store->consumed >= 0) {
    fail(now, "SC id %d answered failure, but its write left the cache", a->id);
    return 1;
  }
  (void)entry;
  return 0;
}

// a snoop of the atomic's line still owes its data to the home
static int snoop_data_owed;

void gl_ref_amo_owed(int owed) { snoop_data_owed = owed; }

int gl_ref_amo_response(int id, int status, int64_t data, int64_t cycle) {
  atomic_t *a = &atom;
  line_t *entry;
  store_t *store;
  uint64_t now = (uint64_t)cycle;
  uint64_t value = (uint64_t)data;
  int bad = 0;
  if (!a->open) {
    fail(cycle, "atomic response id %d with no atomic open", id);
    return 1;
  }
  a->open = 0;
  atomics_checked++;
  if (id != a->id) {
    fail(cycle, "atomic response id %d, the open atomic has id %d", id, a->id);
    bad = 1;
  }
  if (status != LD_OK && status != LD_ERROR) {
    fail(cycle, "atomic id %d answered with status %d, not OK or ERROR", a->id, status);
    return 1;
  }
  entry = find_line(a->line, 1);
  store = a->index >= 0 ? &entry->stores[a->index] : NULL;

  // errors
  if (a->bad_op || a->misaligned) {
    if (status != LD_ERROR) {
      fail(cycle, "atomic id %d op %d %s at offset %d answered OK, expected ERROR", a->id, a->op,
           a->bad_op ? "(undefined op)" : "misaligned", a->offset);
      return 1;
    }
    return bad;
  }
  if (status == LD_ERROR) {
    uint64_t late_beat;
    int filled = error_fill_between(entry, a->req, now, &late_beat);
    if (a->op < AMO_CBO_CLEAN && a->op != AMO_SC && !filled && late_beat != NOT_YET) {
      fail(cycle,
           "atomic id %d op %d to line %llx answered ERROR, but its request transferred at cycle "
           "%llu and the last beat of the line's error fill came at cycle %llu (lead %llu)",
           a->id, a->op, (unsigned long long)a->line, (unsigned long long)a->req,
           (unsigned long long)late_beat, (unsigned long long)fill_error_lead);
      bad = 1;
    } else if (a->op >= AMO_CBO_CLEAN || a->op == AMO_SC || !filled) {
      fail(cycle, "atomic id %d op %d to line %llx answered ERROR with no error fill for it",
           a->id, a->op, (unsigned long long)a->line);
      bad = 1;
    }
    if (a->op == AMO_LR) resv.valid = 0;
    if (store) {
      if (store->consumed >= 0) {
        fail(cycle, "atomic id %d answered ERROR, but its write left the cache", a->id);
        bad = 1;
      }
      store->consumed = ST_DROPPED;
      advance_live(entry);
    }
    return bad;
  }

  // LR: any version current while it was open
  if (a->op == AMO_LR) {
    int newest = entry->num_versions - 1;
    int oldest = entry->num_versions > MAX_VERSIONS ? entry->num_versions - MAX_VERSIONS : 0;
    int found = 0;
    int dropping[MAX_DROPPABLE];
    int num_droppable = droppable(entry, dropping);
    int dropped = 0;
    for (int d = 0; d <= num_droppable && !found; d++) {
      hide_dropped(entry, dropping, num_droppable, d);
      for (int v = newest; v >= oldest && !found; v--) {
        uint64_t end = (v == newest) ? UINT64_MAX : entry->versions[(v + 1) % MAX_VERSIONS].start;
        if (entry->versions[v % MAX_VERSIONS].start > now) continue;
        if (end <= a->req) break;
        if (widen(chain_word(entry, v, a), a->width) == value) found = 1;
      }
      if (found) dropped = d;
    }
    take_drop(entry, dropping, num_droppable, dropped);
    if (!found) {
      fail(cycle, "LR id %d line %llx offset %d returned %016llx, latest value %016llx", a->id,
           (unsigned long long)a->line, a->offset, (unsigned long long)value,
           (unsigned long long)widen(chain_word(entry, newest, a), a->width));
      bad = 1;
    }
    if (resv.valid && resv.line == a->line && resv.lr_req == a->req) resv.lr_rsp = now;
    return bad;
  }

  // SC
  if (a->op == AMO_SC) {
    if (value > 1) {
      fail(cycle, "SC id %d returned %016llx, not 0 or 1", a->id, (unsigned long long)value);
      bad = 1;
    } else {
      bad |= check_sc(a, entry, store, value == 0, now);
      if (value == 0) {
        settle_write(store, store->operand, now);
      } else {
        store->consumed = ST_DROPPED;
        advance_live(entry);
      }
    }
    resv.valid = 0;
    return bad;
  }

  // CBO: data 0, and the line's earlier stores are at the home. A snoop that took the line
  // first may still owe its data, which then carries them.
  if (a->op >= AMO_CBO_CLEAN) {
    if (value != 0) {
      fail(cycle, "CBO id %d returned %016llx, not 0", a->id, (unsigned long long)value);
      bad = 1;
    }
    int dropping[MAX_DROPPABLE];
    int num_droppable = droppable(entry, dropping);
    int dropped = 0;
    for (int i = entry->first_live; i < entry->num_stores && !snoop_data_owed; i++) {
      store_t *earlier = &entry->stores[i];
      int position = drop_position(dropping, num_droppable, i);
      if (!store_live(earlier) || earlier->transfer == NOT_YET || earlier->transfer >= a->req)
        continue;
      if (position >= 0) {
        dropped = position + 1;
        continue;
      }
      fail(cycle,
           "CBO id %d op %d answered, but the %s to line %llx word %d transferred at cycle %llu "
           "has not reached the home",
           a->id, a->op, earlier->atomic ? "atomic" : "store", (unsigned long long)a->line,
           earlier->word, (unsigned long long)earlier->transfer);
      bad = 1;
      break;
    }
    take_drop(entry, dropping, num_droppable, dropped);
    return bad;
  }

  // AMO: the old value it read, and its write from that value
  {
    uint64_t expected;
    int ok;
    if (store->consumed >= 0) {
      expected = store->old_seen;
      ok = widen(expected, a->width) == value;
      if (!ok && a->included_amb) {
        uint64_t other = chain_word(entry, entry->num_versions - 1, a);
        if (widen(other, a->width) == value) {
          store->consumed = ST_PENDING;
          expected = other;
          ok = 1;
        }
      }
    } else {
      int dropping[MAX_DROPPABLE];
      int num_droppable = droppable(entry, dropping);
      int dropped = 0;
      ok = 0;
      for (int d = 0; d <= num_droppable && !ok; d++) {
        hide_dropped(entry, dropping, num_droppable, d);
        ok = widen(chain_word(entry, entry->num_versions - 1, a), a->width) == value;
        if (ok) dropped = d;
      }
      take_drop(entry, dropping, num_droppable, dropped);
      expected = chain_word(entry, entry->num_versions - 1, a);
      if (!ok && a->amb_valid && widen(a->amb_old, a->width) == value) {
        store->consumed = a->amb_version;
        expected = a->amb_old;
        ok = 1;
      }
    }
    if (!ok) {
      fail(cycle, "AMO id %d op %d %s line %llx offset %d returned %016llx, expected %016llx",
           a->id, a->op, a->width == 8 ? "D" : "W", (unsigned long long)a->line, a->offset,
           (unsigned long long)value, (unsigned long long)widen(expected, a->width));
      bad = 1;
    }
    settle_write(store, amo_compute(a->op, a->width, expected, store->operand), now);
    advance_live(entry);
  }
  return bad;
}

// Reset of the cache: the open atomic is lost with no response, and the reservation with it.
void gl_ref_amo_reset(int64_t cycle) {
  if (atom.open && atom.index >= 0) {
    line_t *entry = find_line(atom.line, 1);
    entry->stores[atom.index].consumed = ST_DROPPED;
    advance_live(entry);
  }
  atom.open = 0;
  gl_ref_line_event(-1, EV_RESET, cycle);
  resv.valid = 0;
}

// At the end of a flush-all every store and atomic write from before its start is at the home.
int gl_ref_flush_done(int64_t start, int64_t cycle) {
  int bad = 0;
  for (int i = 0; i < MAX_LINES; i++) {
    line_t *entry = &lines[i];
    int dropping[MAX_DROPPABLE];
    int num_droppable, dropped = 0;
    if (!entry->used) continue;
    num_droppable = droppable(entry, dropping);
    for (int s = entry->first_live; s < entry->num_stores; s++) {
      store_t *store = &entry->stores[s];
      int position = drop_position(dropping, num_droppable, s);
      if (!store_live(store) || open_atomic(store) || store->transfer == NOT_YET ||
          store->transfer >= (uint64_t)start)
        continue;
      if (position >= 0) {
        dropped = position + 1;
        continue;
      }
      if (bad++ < 4)
        fail(cycle,
             "flush-all ended, but the %s to line %llx word %d transferred at cycle %llu has not "
             "reached the home",
             store->atomic ? "atomic" : "store", (unsigned long long)entry->line, store->word,
             (unsigned long long)store->transfer);
    }
    take_drop(entry, dropping, num_droppable, dropped);
  }
  return bad;
}

// END OF TEST
// a run stopped early has work in flight, so only a complete run looks for lost messages
int gl_ref_final(int64_t cycle, int complete) {
  if (!complete) {
    printf("[ref] run stopped early, lost loads and messages not checked\n");
    printf("[ref] %ld load values checked, %ld state changes checked, %ld errors\n", checked_loads,
           checked_states, errors);
    return (int)errors;
  }
  lost_stores((uint64_t)cycle);
  if (atom.open)
    fail(cycle, "atomic id %d op %d sent at cycle %llu never answered", atom.id, atom.op,
         (unsigned long long)atom.req);
  for (int i = 0; i < num_held_fails; i++)
    fail(cycle,
         "SC id %d answered failure at cycle %llu with its reservation set, and line %llx never "
         "left the cache",
         held_fails[i].id, (unsigned long long)held_fails[i].sc_rsp,
         (unsigned long long)held_fails[i].line);
  for (int i = 0; i < NUM_IDS; i++)
    if (loads[i].state == LQ_INFLIGHT)
      fail(cycle, "load id %d issued at cycle %llu never answered", i,
           (unsigned long long)loads[i].issue);
  for (int kind = 0; kind < MSG_KINDS; kind++)
    for (int key = 0; key < MAX_KEYS; key++)
      for (int i = 0; i < opens[kind][key].num; i++)
        fail(cycle, "%s for key %d opened at cycle %llu never arrived", msg_name[kind], key,
             (unsigned long long)opens[kind][key].entry[i].opened);
  printf("[ref] %ld load values checked, %ld state changes checked, %ld errors\n", checked_loads,
         checked_states, errors);
  printf("[ref] %ld stores transferred, %ld seen in data leaving the cache, %ld dropped\n",
         checked_stores, performed_stores, dropped_stores);
  if (atomics_checked)
    printf("[ref] %ld atomics checked, %ld SC passed, %ld SC failed, %ld SC outcomes left to "
           "timing\n",
           atomics_checked, sc_passed, sc_failed, sc_timing);
  return (int)errors;
}

int gl_ref_errors(void) { return (int)errors; }

#ifdef __cplusplus
}
#endif
