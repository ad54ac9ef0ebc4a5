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

typedef struct {
  int used;
  uint64_t line;
  int num_versions;  // total ever written
  version_t versions[MAX_VERSIONS];
  int state[MAX_AGENTS];
  uint64_t err_fill[MAX_ERRFILLS];
  int num_err_fill;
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
  free(lines);
  lines = (line_t *)calloc(MAX_LINES, sizeof(line_t));
  memset(loads, 0, sizeof(loads));
  memset(opens, 0, sizeof(opens));
  errors = 0;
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

  // any value current somewhere in [issue, response] is legal
  {
    int newest = entry->num_versions - 1;
    int oldest = entry->num_versions > MAX_VERSIONS ? entry->num_versions - MAX_VERSIONS : 0;
    uint64_t expected_latest = extract(entry->versions[newest % MAX_VERSIONS].data, load->offset,
                                       load->size, load->sign);
    for (int v = newest; v >= oldest; v--) {
      version_t *version = &entry->versions[v % MAX_VERSIONS];
      uint64_t end = (v == newest) ? UINT64_MAX : entry->versions[(v + 1) % MAX_VERSIONS].start;
      if (version->start > now) continue;
      if (end <= load->issue) break;
      if (extract(version->data, load->offset, load->size, load->sign) == (uint64_t)value) {
        if (verbose > 1)
          printf("[ref] cycle %llu load id %d line %llx +%d ok %016llx\n", (unsigned long long)now,
                 id, (unsigned long long)load->line, load->offset, (unsigned long long)value);
        return 0;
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
         (unsigned long long)value, (unsigned long long)expected_latest,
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
  return (int)errors;
}

int gl_ref_errors(void) { return (int)errors; }

#ifdef __cplusplus
}
#endif
