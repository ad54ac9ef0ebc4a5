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
// A load may merge into an MSHR whose error beats are already in the cache's receive buffer.
#define ERR_SLACK 32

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

typedef struct {
  uint64_t transfer;  // NOT_YET while the core still offers it
  int word;
  uint8_t mask;
  uint8_t data[8];
  int consumed;  // version that holds it, or ST_PENDING or ST_DROPPED
} store_t;

typedef struct {
  int used;
  uint64_t line;
  int num_versions;  // total ever written
  version_t versions[MAX_VERSIONS];
  int state[MAX_AGENTS];
  uint64_t err_fill[MAX_ERRFILLS];
  int num_err_fill;
  store_t *stores;
  int num_stores;
  int cap_stores;
  int first_live;  // stores before it are consumed or dropped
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
  entry->num_err_fill++;
}

// CORE STORES
static void apply_store(uint8_t *bytes, const store_t *store) {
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

// Data that left the cache (SnpData or WbData). It must be the latest value with a prefix of the
// transferred live stores applied, and that prefix must hold every store known to be performed.
int gl_ref_cache_data(int64_t line, const svBitVecVal *data, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 0);
  uint8_t seen[LINE_BYTES], candidate[LINE_BYTES];
  int live[MAX_VERSIONS * 4];
  int num_live = 0, must = 0, match = -1;
  uint64_t now = (uint64_t)cycle;
  if (!entry || entry->num_versions == 0) {
    fail(cycle, "cache sent data of line %llx that has no value", (unsigned long long)line);
    return 1;
  }
  unpack_line(data, seen);
  memcpy(candidate, entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data, LINE_BYTES);
  for (int i = entry->first_live; i < entry->num_stores && num_live < MAX_VERSIONS * 4; i++) {
    store_t *store = &entry->stores[i];
    if (!store_live(store) || store->transfer == NOT_YET || store->transfer >= now) continue;
    live[num_live++] = i;
    if (store->transfer < performed_before) must = num_live;
  }
  for (int k = 0; k <= num_live; k++) {
    if (k > 0) apply_store(candidate, &entry->stores[live[k - 1]]);
    if (match < 0 && !memcmp(candidate, seen, LINE_BYTES)) match = k;
  }
  if (match < 0) {
    fail(cycle,
         "data of line %llx from the cache is the latest value with no prefix of its %d live "
         "stores applied",
         (unsigned long long)line, num_live);
    describe_diff(cycle, candidate, seen);
    gl_ref_version(line, data, cycle);
    return 1;
  }
  if (match < must) {
    store_t *store = &entry->stores[live[match]];
    fail(cycle,
         "data of line %llx from the cache lacks the store to word %d mask %02x transferred at "
         "cycle %llu, although sb_empty_o was high after it (%d of %d stores seen)",
         (unsigned long long)line, store->word, store->mask, (unsigned long long)store->transfer,
         match, must);
  }
  if (match > 0 || memcmp(seen, entry->versions[(entry->num_versions - 1) % MAX_VERSIONS].data,
                          LINE_BYTES)) {
    gl_ref_version(line, data, cycle);
    for (int k = 0; k < match; k++) entry->stores[live[k]].consumed = entry->num_versions - 1;
    performed_stores += match;
    advance_live(entry);
  }
  return match < must;
}

// The cache gave the line up without data (Evict, or a snoop answered without data). No store
// known to be performed may be left behind.
int gl_ref_cache_clean(int64_t line, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 0);
  if (!entry) return 0;
  for (int i = entry->first_live; i < entry->num_stores; i++) {
    store_t *store = &entry->stores[i];
    if (store_live(store) && store->transfer < performed_before) {
      fail(cycle,
           "line %llx left the cache without data, but its store to word %d mask %02x "
           "transferred at cycle %llu was performed (sb_empty_o high at cycle %llu)",
           (unsigned long long)line, store->word, store->mask,
           (unsigned long long)store->transfer, (unsigned long long)performed_before);
      return 1;
    }
  }
  return 0;
}

static void drop_stores(line_t *entry, uint64_t before) {
  for (int i = entry->first_live; i < entry->num_stores; i++) {
    store_t *store = &entry->stores[i];
    if (store_live(store) && store->transfer != NOT_YET && store->transfer < before) {
      store->consumed = ST_DROPPED;
      dropped_stores++;
    }
  }
  advance_live(entry);
}

// a fill error for the line drops the stores waiting on it
void gl_ref_st_drop_line(int64_t line, int64_t cycle) {
  line_t *entry = find_line((uint64_t)line, 0);
  if (entry) drop_stores(entry, (uint64_t)cycle);
}

// reset of the cache: every store not yet seen in data is lost
void gl_ref_st_reset(int64_t cycle) {
  for (int i = 0; i < MAX_LINES; i++)
    if (lines[i].used) drop_stores(&lines[i], (uint64_t)cycle + 1);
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
    if (!store_live(store) || store->transfer > (uint64_t)cycle) continue;
    for (int b = 0; b < 8; b++)
      if ((store->mask >> b) & 1) covered[store->word * 8 + b] = 1;
  }
  for (int i = 0; i < (1 << load->size); i++)
    if (load->offset + i >= LINE_BYTES || !covered[load->offset + i]) return 0;
  return 1;
}

// stores that transferred and never showed up in data leaving the cache
static int lost_stores(uint64_t cycle) {
  int lost = 0;
  for (int i = 0; i < MAX_LINES; i++) {
    line_t *entry = &lines[i];
    if (!entry->used) continue;
    for (int s = entry->first_live; s < entry->num_stores; s++) {
      store_t *store = &entry->stores[s];
      if (!store_live(store) || store->transfer == NOT_YET) continue;
      if (lost++ < 10)
        fail(cycle, "store to line %llx word %d mask %02x transferred at cycle %llu was lost",
             (unsigned long long)entry->line, store->word, store->mask,
             (unsigned long long)store->transfer);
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
    for (int i = 0; entry && i < entry->num_err_fill && i < MAX_ERRFILLS; i++)
      if (entry->err_fill[i] + ERR_SLACK >= load->issue && entry->err_fill[i] <= now) ok = 1;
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

  // Any value current somewhere in [issue, response] is legal, seen through the core's own
  // stores. Stores that transferred before the request are always seen, and any prefix of those
  // that transferred from the request's cycle on may be.
  {
    int newest = entry->num_versions - 1;
    int oldest = entry->num_versions > MAX_VERSIONS ? entry->num_versions - MAX_VERSIONS : 0;
    uint8_t latest[LINE_BYTES];
    memcpy(latest, entry->versions[newest % MAX_VERSIONS].data, LINE_BYTES);
    for (int i = entry->first_live; i < entry->num_stores; i++) {
      store_t *store = &entry->stores[i];
      if (store_live(store) && store->transfer < load->issue) apply_store(latest, store);
    }
    for (int v = newest; v >= oldest; v--) {
      version_t *version = &entry->versions[v % MAX_VERSIONS];
      uint64_t end = (v == newest) ? UINT64_MAX : entry->versions[(v + 1) % MAX_VERSIONS].start;
      uint8_t bytes[LINE_BYTES];
      if (version->start > now) continue;
      if (end <= load->issue) break;
      memcpy(bytes, version->data, LINE_BYTES);
      for (int i = 0; i < entry->num_stores; i++) {
        store_t *store = &entry->stores[i];
        if (store->consumed == ST_DROPPED || store->transfer >= load->issue) continue;
        if (store->consumed == ST_PENDING || store->consumed > v) apply_store(bytes, store);
      }
      for (int i = 0;; i++) {
        store_t *store = NULL;
        if (extract(bytes, load->offset, load->size, load->sign) == (uint64_t)value) {
          if (verbose > 1)
            printf("[ref] cycle %llu load id %d line %llx +%d ok %016llx\n",
                   (unsigned long long)now, id, (unsigned long long)load->line, load->offset,
                   (unsigned long long)value);
          return 0;
        }
        for (; i < entry->num_stores; i++) {
          store_t *next = &entry->stores[i];
          if (next->consumed == ST_DROPPED || next->transfer < load->issue || next->transfer > now)
            continue;
          if (next->consumed == ST_PENDING || next->consumed > v) {
            store = next;
            break;
          }
        }
        if (!store) break;
        apply_store(bytes, store);
      }
      if (v == oldest && entry->num_versions > MAX_VERSIONS && end > load->issue) {
        fail(cycle, "load id %d: line history too short to check", id);
        return 1;
      }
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
  return (int)errors;
}

int gl_ref_errors(void) { return (int)errors; }

#ifdef __cplusplus
}
#endif
