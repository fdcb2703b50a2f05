/* Gilding-EVB transaction-level reference model */

#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NUM_CHIPS 4
#define CAM_ENTRIES 64
#define MAX_ACCEPTS (1 << 20)
#define MAX_FRAGMENTS (1 << 20)
#define MAX_EPOCHS 256
#define TABLE_ENTRIES 64
#define RECENT_ACCEPTS 16
#define NUM_UPLINKS 2
#define MAX_UPLINK_CHANGES 1024

/* Ambiguity windows at the ports, in cycles */
#define HEADER_MIN 4
#define HEADER_MAX 16
#define TRAILER_SETTLE 40
#define QUARANTINE_SETTLE 24

typedef int64_t cycle_t;

/* zlib */

/* crc32 is taken from zlib. Where the simulator does not link zlib into the
   DPI library we open the system's shared zlib at run time. */
typedef unsigned long (*crc32_function)(unsigned long, const unsigned char *, unsigned int);
static crc32_function crc32_pointer;

uint32_t gm_zlib_crc32(const uint8_t *buffer, unsigned length) {
  if (!crc32_pointer) {
    void *library = dlopen("libz.so.1", RTLD_NOW | RTLD_GLOBAL);
    if (!library) library = dlopen("libz.so", RTLD_NOW | RTLD_GLOBAL);
    if (library) crc32_pointer = (crc32_function)dlsym(library, "crc32");
    if (!crc32_pointer) {
      fprintf(stderr, "MODEL ERROR: zlib crc32 not found\n");
      exit(2);
    }
  }
  return (uint32_t)crc32_pointer(0UL, buffer, length);
}

/* Registers */

enum {
  REG_ID = 0x000, REG_CTRL = 0x004, REG_STATUS = 0x008, REG_OCCUPANCY = 0x00C,
  REG_TIMEOUT = 0x010, REG_FILTER = 0x014, REG_QUOTA = 0x018, REG_CREDIT = 0x01C,
  REG_BUSY_PAGES = 0x020, REG_BUSY_ENTRIES = 0x024, REG_STATUS_PERIOD = 0x028,
  REG_HEALTH = 0x02C, REG_LOCK_LOSS_LIMIT = 0x030, REG_UPLINK_MAP = 0x034, REG_ECC_INJECT = 0x040,
  REG_ECC_ERROR_INFO = 0x044, REG_PAGES_LOST = 0x048, REG_UPLINK_CTRL = 0x04C
};

/* The block with one uplink answers as version 2 and has no uplink registers */
#define ID_VALUE_ONE_UPLINK 0x474C4402u
#define ID_VALUE 0x474C4403u
#define COUNTERS_LAST_ONE_UPLINK 0x0A0u
#define COUNTERS_LAST 0x0B0u
#define UPLINK_CTRL_FIELDS 0x00000301u
#define UPLINK_CTRL_RESET 0x00000300u
#define CTRL_FIELDS 0x000F0F10u
#define CTRL_RECLAIM 0x00000010u
#define ECC_INJECT_FIELDS 0x00010307u
#define ECC_INJECT_ARMED 0x00010000u

enum {
  C_LOCK_LOSSES, C_BIT_ERRORS, C_CRC_ERRORS, C_REGIONS_RECEIVED, C_REGIONS_MASKED,
  C_REGIONS_TRUNCATED, C_REGIONS_DROPPED, C_FRAGMENTS_LATE, C_FRAGMENTS_DUPLICATE,
  C_FRAGMENTS_UNMATCHED, C_FRAGMENTS_DESYNC, C_FRAGMENTS_QUARANTINED, C_FRAGMENTS_TRUNCATED,
  C_FRAGMENTS_LOST, C_DATA_OUTSIDE, C_TIMEOUTS, C_QUARANTINES, C_READBACK_OVERFLOWS,
  C_FRAGMENTS_CORRUPTED, NUM_CHIP_COUNTERS
};

static const char *chip_counter_names[NUM_CHIP_COUNTERS] = {
  "LOCK_LOSSES", "BIT_ERRORS", "CRC_ERRORS", "REGIONS_RECEIVED", "REGIONS_MASKED",
  "REGIONS_TRUNCATED", "REGIONS_DROPPED", "FRAGMENTS_LATE", "FRAGMENTS_DUPLICATE",
  "FRAGMENTS_UNMATCHED", "FRAGMENTS_DESYNC", "FRAGMENTS_QUARANTINED", "FRAGMENTS_TRUNCATED",
  "FRAGMENTS_LOST", "DATA_OUTSIDE", "TIMEOUTS", "QUARANTINES", "READBACK_OVERFLOWS",
  "FRAGMENTS_CORRUPTED"
};

typedef struct {
  uint32_t timeout;
  uint32_t filter;
  uint32_t uplink_map;
  uint32_t cam[NUM_CHIPS][CAM_ENTRIES];
} epoch_config_t;

typedef struct {
  uint32_t ctrl_rw;
  uint32_t timeout, filter, quota, credit, busy_pages, busy_entries, status_period;
  uint32_t health, lock_loss_limit, uplink_map;
  uint32_t ecc_inject;
  uint32_t uplink_ctrl;
  uint32_t cam[NUM_CHIPS][CAM_ENTRIES];
  int cam_staged;
} shadow_t;

static shadow_t shadow;
static epoch_config_t epochs[MAX_EPOCHS];
static int epoch_count;
static int epoch_current;
static int commit_pending_epoch = -1;

/* Counters: a range per counter, widened where the outcome is timing dependent */
typedef struct {
  int64_t low, high;
} range_t;

static range_t chip_counter[NUM_CHIPS][NUM_CHIP_COUNTERS];
static range_t regions_kept[NUM_CHIPS];
static int64_t lockloss_trailer_regions_low[NUM_CHIPS], lockloss_trailer_regions_high[NUM_CHIPS];
static int loose_counters[NUM_CHIPS];

static void count(int chip, int which, int64_t low, int64_t high) {
  chip_counter[chip][which].low += low;
  chip_counter[chip][which].high += high;
}

/* COUNTER_CLEAR taken in traffic, or -1. An increment that falls somewhere
   in [first, last] surely counts after it when first is later than the clear
   edge, and may count when last is; one on the clear edge itself is lost. */
static cycle_t clear_cycle = -1;

static int after_clear(cycle_t time) { return clear_cycle < 0 || time > clear_cycle; }

static void count_span(int chip, int which, int64_t low, int64_t high, cycle_t first, cycle_t last) {
  if (!after_clear(first)) low = 0;
  if (!after_clear(last)) high = 0;
  count(chip, which, low, high);
}

/* Records */

typedef struct {
  uint16_t address;
  uint8_t hitmap;
  uint8_t tot[8];
} record_t;

static int record_bits(const record_t *r) {
  return 23 + 4 * __builtin_popcount(r->hitmap);
}

/* Accepts */

/* MISSED: passed over on a disabled uplink, so rejected or discarded. DISCARDED: its packet was
   seen cut by a disable. */
enum { ACCEPT_UNKNOWN, ACCEPT_TAKEN, ACCEPT_REJECTED, ACCEPT_MISSED, ACCEPT_DISCARDED };

typedef struct {
  uint32_t id;
  uint16_t bcid;
  cycle_t cycle;
  int epoch;
  int status;
  int outstanding;
  cycle_t deadline;
  int resolved;
  int uplink;
  int discard_counted;
} accept_t;

static accept_t *accepts;
static int accept_count;
static int accept_counter_start;
static int resolved_prefix;

/* Uplinks: the first accept of each uplink not yet passed by its events */
static int uplinks_built = 1;
static int uplink_seen_next[NUM_UPLINKS];

/* Enable and monitoring owner history: the edge of each write of UPLINK_CTRL that changed them */
typedef struct {
  cycle_t cycle;
  uint32_t value;
} uplink_change_t;

static uplink_change_t uplink_changes[MAX_UPLINK_CHANGES];
static int uplink_change_count;

/* Fragments */

enum { LOCKLOSS_NONE, LOCKLOSS_NEXT_HEADER, LOCKLOSS_SAME_TRAILER, LOCKLOSS_OTHER_TRAILER };

typedef struct {
  int chip;
  int header_lost;
  cycle_t header_cycle;
  cycle_t trailer_cycle;
  uint8_t tag;
  uint16_t bcid;
  uint8_t header_bytes[8];
  uint64_t *blocks;
  int block_count, block_capacity;
  int has_trailer;
  uint16_t trailer_count;
  uint8_t trailer_tag;
  uint32_t trailer_crc;
  int lockloss;
  int truth_l1id_index;
  int64_t extended_index;
  int classified;
  /* receiver view */
  record_t *records;
  int record_count;
  int crc_error;
  int incomplete;
  int decided;
  int maybe_bound;
  int closed_early;
} fragment_t;

static fragment_t *fragments;
static int fragment_count;
static int fragment_counter_start;

/* Chip health */

typedef struct {
  cycle_t low, high;
} window_t;

#define MAX_QUARANTINES 1024
typedef struct {
  window_t quarantine[MAX_QUARANTINES];
  window_t rejoin[MAX_QUARANTINES];
  int rejoin_offset[MAX_QUARANTINES];
  int count;
  int resyncing;
  int offset;
  cycle_t pulse_seen[MAX_QUARANTINES];
  int pulse_count;
  int chip_reset;
  cycle_t chip_reset_since;
  window_t chip_reset_window[MAX_QUARANTINES];
  int chip_reset_count;
  cycle_t release[MAX_QUARANTINES];
  int release_count;
} health_t;

/* After CHIP_RESET clears, the path hunts for lock again */
#define RELOCK_CYCLES 2500

static health_t health[NUM_CHIPS];
static int health_quarantine_allowed[NUM_CHIPS];

/* Rejoin candidates whose outcome later accepts could still change */
#define REJOIN_HISTORY 16
typedef struct {
  int active;
  cycle_t header_cycle;
  uint16_t bcid;
  int matches;
} rejoin_check_t;

static rejoin_check_t rejoin_check[NUM_CHIPS];
static int rejoin_matches(int newest, uint16_t bcid);
void gm_expect_quarantine(int chip, long long low, long long high);
static int errors_total;
/* Double errors read so far, and events taken since reset, whose count gives the table entry */
static int ecc_double_count;
static int64_t events_taken;
static int strict_truncation[NUM_CHIPS];
static cycle_t reset_cycle;
static int64_t events_sent[NUM_UPLINKS], event_words[NUM_UPLINKS];
/* Events sent since reset, which no clear touches, and the counts of the last status packet on
   each uplink. The uplink of a monitoring packet is the one that gm_monitor_start last named. */
static int64_t events_since_reset[NUM_UPLINKS], status_events[NUM_UPLINKS][NUM_UPLINKS];
static int monitor_uplink;

static void model_error(const char *format, const char *detail) {
  errors_total++;
  fprintf(stdout, "MODEL ERROR: %s %s\n", format, detail ? detail : "");
}

/* Reset */

static void reset_shadow(void) {
  memset(&shadow, 0, sizeof shadow);
  shadow.timeout = 0x000007D0;
  shadow.filter = 0x00FF0000;
  shadow.quota = 0x00030030;
  shadow.credit = 0x04000078;
  shadow.busy_pages = 0x018001C0;
  shadow.busy_entries = 0x00300038;
  shadow.health = 0x00042000;
  shadow.lock_loss_limit = 0x00001000;
  shadow.uplink_ctrl = UPLINK_CTRL_RESET;
}

static void free_fragments(void) {
  for (int i = 0; i < fragment_count; i++) {
    free(fragments[i].blocks);
    free(fragments[i].records);
  }
  fragment_count = 0;
}

void gm_reset(long long cycle) {
  if (!accepts) accepts = (accept_t *)calloc(MAX_ACCEPTS, sizeof(accept_t));
  if (!fragments) fragments = (fragment_t *)calloc(MAX_FRAGMENTS, sizeof(fragment_t));
  free_fragments();
  reset_shadow();
  memset(epochs, 0, sizeof epochs);
  epochs[0].timeout = shadow.timeout;
  epochs[0].filter = shadow.filter;
  epoch_count = 1;
  epoch_current = 0;
  commit_pending_epoch = -1;
  memset(chip_counter, 0, sizeof chip_counter);
  memset(regions_kept, 0, sizeof regions_kept);
  memset(lockloss_trailer_regions_low, 0, sizeof lockloss_trailer_regions_low);
  memset(lockloss_trailer_regions_high, 0, sizeof lockloss_trailer_regions_high);
  memset(loose_counters, 0, sizeof loose_counters);
  memset(health, 0, sizeof health);
  memset(health_quarantine_allowed, 0, sizeof health_quarantine_allowed);
  memset(rejoin_check, 0, sizeof rejoin_check);
  clear_cycle = -1;
  accept_count = 0;
  accept_counter_start = 0;
  resolved_prefix = 0;
  memset(uplink_seen_next, 0, sizeof uplink_seen_next);
  uplink_change_count = 0;
  fragment_counter_start = 0;
  reset_cycle = cycle;
  memset(events_sent, 0, sizeof events_sent);
  memset(event_words, 0, sizeof event_words);
  memset(events_since_reset, 0, sizeof events_since_reset);
  memset(status_events, 0, sizeof status_events);
  monitor_uplink = 0;
  ecc_double_count = 0;
  events_taken = 0;
}

void gm_strict_truncation(int chip, int strict) { strict_truncation[chip] = strict; }

/* Uplinks of the top under test, 1 or 2, set once before the first reset */
void gm_uplinks(int count) { uplinks_built = count >= NUM_UPLINKS ? NUM_UPLINKS : 1; }

int gm_errors(void) { return errors_total; }

/* APB */

static int config_index(uint32_t address) {
  switch (address) {
    case REG_TIMEOUT: return 0;
    case REG_FILTER: return 1;
    case REG_QUOTA: return 2;
    case REG_CREDIT: return 3;
    case REG_BUSY_PAGES: return 4;
    case REG_BUSY_ENTRIES: return 5;
    case REG_STATUS_PERIOD: return 6;
    case REG_HEALTH: return 7;
    case REG_LOCK_LOSS_LIMIT: return 8;
    case REG_UPLINK_MAP: return uplinks_built > 1 ? 9 : -1;
    default: return -1;
  }
}

static uint32_t *config_slot(int index) {
  uint32_t *slots[] = {&shadow.timeout, &shadow.filter, &shadow.quota, &shadow.credit,
                       &shadow.busy_pages, &shadow.busy_entries, &shadow.status_period,
                       &shadow.health, &shadow.lock_loss_limit, &shadow.uplink_map};
  return slots[index];
}

static const uint32_t config_fields[10] = {
  0x0000FFFF, 0x0FFF000F, 0x000701FF, 0xFFFF0FFF, 0x03FF03FF, 0x007F007F, 0x0000FFFF,
  0x000FFFFF, 0x0000FFFF, 0x0000FFFF
};

static int config_legal(int index, uint32_t value) {
  switch (index) {
    case 0: return (value & 0xFFFF) != 0;
    case 2: return 4 * (value & 0x1FF) <= 512 && ((value >> 16) & 7) != 7;
    case 4: return ((value >> 16) & 0x3FF) <= (value & 0x3FF);
    case 5: return ((value >> 16) & 0x7F) <= (value & 0x7F);
    default: return 1;
  }
}

static uint32_t strobe_merge(uint32_t old, uint32_t data, int strobe) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strobe & (1 << b)) mask |= 0xFFu << (8 * b);
  return (old & ~mask) | (data & mask);
}

static int oldest_unpassed(void) {
  int oldest = accept_count;
  for (int u = 0; u < NUM_UPLINKS; u++)
    if (uplink_seen_next[u] < oldest) oldest = uplink_seen_next[u];
  return oldest;
}

/* Some earlier-epoch event may still be waiting for its uplink */
static int commit_pending_possible(void) {
  if (commit_pending_epoch < 0) return 0;
  for (int i = oldest_unpassed(); i < accept_count; i++)
    if (accepts[i].epoch < commit_pending_epoch && !accepts[i].resolved) return 1;
  return 0;
}

/* Uplink control history. A write on edge w acts from edge w + 1, and an uplink may still
   start a word on edge w + 1 under the old value, so on that edge either value holds. */
static uint32_t uplink_ctrl_before(cycle_t cycle) {
  uint32_t value = UPLINK_CTRL_RESET;
  for (int k = 0; k < uplink_change_count && uplink_changes[k].cycle < cycle; k++) value = uplink_changes[k].value;
  return value;
}

static int uplink_of(const accept_t *a) {
  return (int)((epochs[a->epoch].uplink_map >> (a->id & 0xF)) & 1);
}

/* Whether an event of uplink u accepted on the given edge can have been discarded: the uplink
   was disabled at some time after the accept. A packet still draining when the uplink is
   enabled again is dropped too, so a disable that ended after the accept counts. */
static int discard_possible(int uplink, cycle_t accept_cycle) {
  int enabled = 1;
  for (int k = 0; k < uplink_change_count; k++) {
    int now = (int)((uplink_changes[k].value >> (8 + uplink)) & 1);
    if (!enabled && now && uplink_changes[k].cycle + 2 >= accept_cycle) return 1;
    enabled = now;
  }
  return !enabled;
}

/* A monitoring packet first offered on an uplink on the given edge must have the monitoring
   class there, and the uplink must be enabled. Returns 0 when it may start there. */
int gm_monitor_start(int uplink, long long cycle) {
  int allowed = 0;
  monitor_uplink = uplink >= 0 && uplink < NUM_UPLINKS ? uplink : 0;
  for (int edge = 0; edge < 2; edge++) {
    uint32_t value = uplink_ctrl_before(cycle - edge);
    if ((int)(value & 1) == uplink && ((value >> (8 + uplink)) & 1)) allowed = 1;
  }
  if (uplinks_built == 1) allowed = uplink == 0;
  if (allowed) return 0;
  char text[160];
  snprintf(text, sizeof text, "monitoring packet started on uplink %d at cycle %lld, UPLINK_CTRL 0x%08x",
           uplink, cycle, uplink_ctrl_before(cycle));
  model_error(text, NULL);
  return 1;
}

static int uplink_held;

/* The testbench holds up_ready low, so no event can leave */
void gm_uplink_held(int held) { uplink_held = held; }

/* Returns the expected pslverr: 0, 1, or 2 where either is correct. The
   write changes the model only where the block took it, so that one refused
   write is reported once and not again in every later event. */
int gm_apb_write(long long cycle, int address, int data, int strobe, int actual_error) {
  uint32_t a = (uint32_t)address, d = (uint32_t)data;
  if (a & 3) return 1;
  uint32_t counters_last = uplinks_built > 1 ? COUNTERS_LAST : COUNTERS_LAST_ONE_UPLINK;
  if (a == REG_ID || a == REG_STATUS || a == REG_OCCUPANCY || a == REG_ECC_ERROR_INFO ||
      a == REG_PAGES_LOST || (a >= 0x080 && a <= counters_last) || (a >= 0x100 && a < 0x300))
    return 1;
  if (a == REG_UPLINK_CTRL) {
    if (uplinks_built == 1) return 1;
    uint32_t value = strobe_merge(shadow.uplink_ctrl, d, strobe) & UPLINK_CTRL_FIELDS;
    if (!actual_error && value != shadow.uplink_ctrl) {
      if (uplink_change_count >= MAX_UPLINK_CHANGES) {
        model_error("too many uplink control changes", NULL);
      } else {
        uplink_changes[uplink_change_count].cycle = cycle;
        uplink_changes[uplink_change_count].value = value;
        uplink_change_count++;
      }
    }
    if (!actual_error) shadow.uplink_ctrl = value;
    return 0;
  }
  if (a == REG_ECC_INJECT) {
    if (!actual_error) shadow.ecc_inject = strobe_merge(shadow.ecc_inject, d, strobe) & ECC_INJECT_FIELDS;
    return 0;
  }
  if (a >= 0x400 && a < 0x800) {
    int chip = (a - 0x400) >> 8, entry = ((a - 0x400) & 0xFF) >> 2;
    if (entry >= CAM_ENTRIES) return 1;
    if (shadow.cam_staged >= 8) return 1;
    if (!actual_error) {
      shadow.cam[chip][entry] = strobe_merge(shadow.cam[chip][entry], d, strobe) & 0x80FF7FFF;
      shadow.cam_staged++;
    }
    return 0;
  }
  if (a == REG_CTRL) {
    uint32_t value = strobe_merge(shadow.ctrl_rw, d, strobe);
    int commit = (value & 1) != 0;
    int expected = 0;
    if (commit && commit_pending_possible()) expected = uplink_held ? 1 : 2;
    if (actual_error) return expected;
    if (commit && epoch_count >= MAX_EPOCHS) {
      model_error("too many commits for the model's epoch table", NULL);
      return expected;
    }
    if (commit) {
      /* New epoch: taken at the next accept */
      epoch_config_t *next = &epochs[epoch_count];
      next->timeout = shadow.timeout & 0xFFFF;
      next->filter = shadow.filter;
      next->uplink_map = uplinks_built > 1 ? shadow.uplink_map & 0xFFFF : 0;
      memcpy(next->cam, shadow.cam, sizeof next->cam);
      commit_pending_epoch = epoch_count;
      epoch_current = epoch_count;
      epoch_count++;
      shadow.cam_staged = 0;
      /* An accept on the edge that completes the write belongs to the new epoch */
      for (int i = accept_count - 1; i >= 0 && accepts[i].cycle >= cycle; i--) {
        accepts[i].epoch = epoch_current;
        accepts[i].deadline = accepts[i].cycle + next->timeout;
        accepts[i].uplink = uplink_of(&accepts[i]);
      }
    }
    uint32_t rw = value & CTRL_FIELDS;
    for (int c = 0; c < NUM_CHIPS; c++) {
      int was_reset = (shadow.ctrl_rw >> (8 + c)) & 1, now_reset = (rw >> (8 + c)) & 1;
      if (now_reset && !was_reset) {
        health[c].chip_reset = 1;
        health[c].chip_reset_since = cycle;
        loose_counters[c] = 1;
      }
      if (!now_reset && was_reset) {
        health_t *h = &health[c];
        h->chip_reset = 0;
        if (h->chip_reset_count < MAX_QUARANTINES) {
          h->chip_reset_window[h->chip_reset_count].low = h->chip_reset_since - HEADER_MAX - TRAILER_SETTLE;
          h->chip_reset_window[h->chip_reset_count].high = cycle + RELOCK_CYCLES;
          h->chip_reset_count++;
        }
      }
      if (((rw >> (16 + c)) & 1) && !((shadow.ctrl_rw >> (16 + c)) & 1)) {
        health_t *h = &health[c];
        if (h->count < MAX_QUARANTINES) {
          h->quarantine[h->count].low = cycle;
          h->quarantine[h->count].high = cycle + QUARANTINE_SETTLE;
          h->rejoin[h->count].low = h->rejoin[h->count].high = INT64_MAX;
          h->count++;
        }
        loose_counters[c] = 1;
      }
      if ((value >> (20 + c)) & 1) {
        health_t *h = &health[c];
        loose_counters[c] = 1;
        if (h->release_count < MAX_QUARANTINES) h->release[h->release_count++] = cycle;
      }
    }
    shadow.ctrl_rw = rw;
    return expected;
  }
  int index = config_index(a);
  if (index < 0) return 1;
  uint32_t *slot = config_slot(index);
  uint32_t value = strobe_merge(*slot, d, strobe) & config_fields[index];
  if (!config_legal(index, value)) return 1;
  if (!actual_error) *slot = value;
  return 0;
}

/* Returns 1 with the value where the read is predicted exactly, 0 where only
   the response is checked (status and counters) */
int gm_apb_read(int address, int *value, int *error) {
  uint32_t a = (uint32_t)address;
  *value = 0;
  *error = 0;
  if (a & 3) { *error = 1; return 1; }
  if (a == REG_ID) { *value = (int)(uplinks_built > 1 ? ID_VALUE : ID_VALUE_ONE_UPLINK); return 1; }
  if (a == REG_UPLINK_CTRL && uplinks_built > 1) { *value = (int)shadow.uplink_ctrl; return 1; }
  /* RECLAIM and ARMED clear by themselves, so these reads are exact only while they are clear */
  if (a == REG_CTRL) { *value = (int)shadow.ctrl_rw; return !(shadow.ctrl_rw & CTRL_RECLAIM); }
  if (a == REG_ECC_INJECT) { *value = (int)shadow.ecc_inject; return !(shadow.ecc_inject & ECC_INJECT_ARMED); }
  if (a == REG_STATUS || a == REG_OCCUPANCY || a == REG_ECC_ERROR_INFO || a == REG_PAGES_LOST) return 0;
  int index = config_index(a);
  if (index >= 0) { *value = (int)*config_slot(index); return 1; }
  if (a >= 0x080 && a <= (uplinks_built > 1 ? COUNTERS_LAST : COUNTERS_LAST_ONE_UPLINK)) return 0;
  if (a >= 0x100 && a < 0x300) {
    int n = ((a - 0x100) & 0x7F) >> 2;
    if (n < NUM_CHIP_COUNTERS) return 0;
    *error = 1;
    return 1;
  }
  if (a >= 0x400 && a < 0x800) {
    int chip = (a - 0x400) >> 8, entry = ((a - 0x400) & 0xFF) >> 2;
    if (entry < CAM_ENTRIES) { *value = (int)shadow.cam[chip][entry]; return 1; }
  }
  *error = 1;
  return 1;
}

/* The testbench saw RECLAIM or ARMED clear, which the block does by itself */
void gm_ecc_self_cleared(int ctrl, int inject) {
  if (ctrl) shadow.ctrl_rw &= ~CTRL_RECLAIM;
  if (inject) shadow.ecc_inject &= ~ECC_INJECT_ARMED;
}

/* Trigger side */

/* With two uplinks an event can leave while an older entry of the other uplink keeps its slot,
   so the events seen no longer bound the freed slots. Only the oldest accepts whose fates are
   all known are surely freed, and the rest may hold entries unless they were rejected. */

static int entries_bound(void) {
  while (resolved_prefix < accept_count && accepts[resolved_prefix].resolved) resolved_prefix++;
  int bound = 0;
  for (int i = resolved_prefix; i < accept_count; i++) bound += accepts[i].status != ACCEPT_REJECTED;
  return bound;
}

void gm_accept(long long cycle, int id, int bcid, int outstanding) {
  if (uplinks_built > 1) outstanding = entries_bound();
  if (accept_count >= MAX_ACCEPTS) {
    model_error("too many accepts", NULL);
    return;
  }
  accept_t *a = &accepts[accept_count++];
  a->id = (uint32_t)id;
  a->bcid = (uint16_t)(bcid & 0xFFF);
  a->cycle = cycle;
  a->epoch = epoch_current;
  a->status = ACCEPT_UNKNOWN;
  a->outstanding = outstanding;
  a->deadline = cycle + epochs[a->epoch].timeout;
  a->resolved = 0;
  a->discard_counted = 0;
  a->uplink = uplink_of(a);

  /* An accept before the header reaches the health unit shifts the history it is compared with */
  for (int c = 0; c < NUM_CHIPS; c++) {
    rejoin_check_t *r = &rejoin_check[c];
    if (!r->active) continue;
    if (cycle > r->header_cycle + HEADER_MAX) {
      r->active = 0;
      continue;
    }
    int matches = rejoin_matches(accept_count - 1, r->bcid);
    if ((matches == 1) != (r->matches == 1)) {
      char text[200];
      snprintf(text, sizeof text, "chip %d: the accept at cycle %lld changes whether the header at cycle %lld rejoins, which cannot be predicted",
               c, (long long)cycle, (long long)r->header_cycle);
      model_error(text, NULL);
      r->active = 0;
    }
  }
}

/* Index of the newest accept on or before a cycle */
static int newest_accept_at(cycle_t cycle) {
  int index = accept_count - 1;
  while (index >= 0 && accepts[index].cycle > cycle) index--;
  return index;
}

static int accept_by_id(uint32_t id) {
  if (accept_count == 0) return -1;
  int64_t delta = (int64_t)(int32_t)(id - accepts[0].id);
  if (delta < 0 || delta >= accept_count) return -1;
  return (int)delta;
}

/* Chip side */

int gm_fragment_new(int chip, int tag, int bcid, int truth_id, int header_lost) {
  if (fragment_count >= MAX_FRAGMENTS) {
    model_error("too many fragments", NULL);
    return 0;
  }
  fragment_t *f = &fragments[fragment_count];
  memset(f, 0, sizeof *f);
  f->chip = chip;
  f->tag = (uint8_t)tag;
  f->bcid = (uint16_t)(bcid & 0xFFF);
  f->header_lost = header_lost;
  f->header_cycle = -1;
  f->trailer_cycle = -1;
  f->extended_index = -2;
  f->truth_l1id_index = accept_by_id((uint32_t)truth_id);
  uint8_t *h = f->header_bytes;
  h[0] = 0x78;
  h[1] = (uint8_t)tag;
  h[2] = (uint8_t)(bcid & 0xFF);
  h[3] = (uint8_t)((bcid >> 8) & 0x0F);
  return fragment_count++;
}

void gm_fragment_header(int handle, long long cycle) {
  fragment_t *f = &fragments[handle];
  f->header_cycle = cycle;
  /* Tag extension against the newest accept, rejected ones included */
  int newest = newest_accept_at(cycle);
  if (newest < 0) {
    f->extended_index = -1;
    return;
  }
  uint8_t low = (uint8_t)(f->tag - health[f->chip].offset);
  uint32_t newest_id = accepts[newest].id;
  uint32_t id = (newest_id & ~0xFFu) | low;
  if (id > newest_id) id -= 256;
  f->extended_index = accept_by_id(id);
  if (f->extended_index < 0) f->extended_index = -1;
}

void gm_fragment_block(int handle, long long payload) {
  fragment_t *f = &fragments[handle];
  if (f->block_count == f->block_capacity) {
    f->block_capacity = f->block_capacity ? 2 * f->block_capacity : 16;
    f->blocks = (uint64_t *)realloc(f->blocks, f->block_capacity * sizeof(uint64_t));
  }
  f->blocks[f->block_count++] = (uint64_t)payload;
}

static int bit_at(const uint64_t *blocks, int block, int position) {
  return (int)((blocks[block] >> position) & 1);
}

/* Unpack the data blocks as the receiver does */
static void parse_fragment(fragment_t *f) {
  int capacity = f->block_count * 3 + 1;
  f->records = (record_t *)calloc(capacity, sizeof(record_t));
  f->record_count = 0;
  f->incomplete = 0;
  int block = 0, position = 0;
  while (block < f->block_count) {
    if (64 - position < 23) {
      block++;
      position = 0;
      continue;
    }
    record_t r;
    memset(&r, 0, sizeof r);
    for (int i = 0; i < 15; i++) r.address |= (uint16_t)(bit_at(f->blocks, block, position + i) << i);
    for (int i = 0; i < 8; i++) r.hitmap |= (uint8_t)(bit_at(f->blocks, block, position + 15 + i) << i);
    position += 23;
    if (r.hitmap == 0) {
      block++;
      position = 0;
      continue;
    }
    int complete = 1;
    for (int pixel = 0; pixel < 8 && complete; pixel++) {
      if (!((r.hitmap >> pixel) & 1)) continue;
      for (int i = 0; i < 4; i++) {
        if (position == 64) {
          block++;
          position = 0;
        }
        if (block >= f->block_count) {
          complete = 0;
          break;
        }
        r.tot[pixel] |= (uint8_t)(bit_at(f->blocks, block, position) << i);
        position++;
      }
    }
    if (!complete) {
      f->incomplete = 1;
      break;
    }
    f->records[f->record_count++] = r;
    if (position == 64) {
      block++;
      position = 0;
    }
  }
}

static void check_crc(fragment_t *f) {
  int length = 8 + 8 * f->block_count;
  uint8_t *buffer = (uint8_t *)malloc(length);
  memcpy(buffer, f->header_bytes, 8);
  for (int b = 0; b < f->block_count; b++)
    for (int k = 0; k < 8; k++) buffer[8 + 8 * b + k] = (uint8_t)(f->blocks[b] >> (8 * k));
  uint32_t crc = gm_zlib_crc32(buffer, length);
  free(buffer);
  f->crc_error = f->incomplete || crc != f->trailer_crc || f->trailer_count != f->record_count;
}

/* The fragment closes at its lock loss; the blocks given so far were received */
void gm_fragment_lockloss(int handle, long long cycle) {
  fragment_t *f = &fragments[handle];
  f->lockloss = LOCKLOSS_NEXT_HEADER;
  f->trailer_cycle = cycle;
  parse_fragment(f);
  f->incomplete = 0;
  f->crc_error = 0;
  f->closed_early = 1;
}

/* mode: LOCKLOSS_* ; the blocks given so far are those received before the loss */
void gm_fragment_trailer(int handle, long long cycle, long long payload, int lockloss) {
  fragment_t *f = &fragments[handle];
  uint64_t p = (uint64_t)payload;
  if (!f->closed_early) f->trailer_cycle = cycle;
  f->has_trailer = 1;
  f->trailer_count = (uint16_t)((p >> 8) & 0xFFFF);
  f->trailer_tag = (uint8_t)((p >> 24) & 0xFF);
  f->trailer_crc = (uint32_t)(p >> 32);
  f->lockloss = lockloss;
  free(f->records);
  parse_fragment(f);
  if (lockloss != LOCKLOSS_NONE) {
    /* A record cut by the loss was never unpacked */
    f->incomplete = 0;
    f->crc_error = 0;
  } else {
    check_crc(f);
  }
  int chip = f->chip;
  if (lockloss == LOCKLOSS_NEXT_HEADER) count(chip, C_FRAGMENTS_LOST, 1, 1);
  if (lockloss == LOCKLOSS_SAME_TRAILER) {
    int64_t share = (int64_t)f->trailer_count - f->record_count;
    if (share < 0) share = 0;
    count(chip, C_REGIONS_TRUNCATED, share, share);
    lockloss_trailer_regions_low[chip] += share;
    lockloss_trailer_regions_high[chip] += share;
  }
  if (lockloss == LOCKLOSS_OTHER_TRAILER) {
    /* The regions of a fragment whose header was not seen are dropped, never received */
    count(chip, C_REGIONS_DROPPED, f->trailer_count, f->trailer_count);
    lockloss_trailer_regions_low[chip] += f->trailer_count;
    lockloss_trailer_regions_high[chip] += f->trailer_count;
  }
}

/* Testbench self-check: what the chip meant to send, against our unpacking */
void gm_fragment_sent_record(int handle, int index, int address, int hitmap, int tots) {
  fragment_t *f = &fragments[handle];
  char text[200];
  if (index >= f->record_count) {
    snprintf(text, sizeof text, "self-check: chip %d fragment %d record %d was not unpacked (%d unpacked)",
             f->chip, handle, index, f->record_count);
    model_error(text, NULL);
    return;
  }
  record_t *r = &f->records[index];
  uint32_t packed = 0;
  for (int p = 0; p < 8; p++) packed |= (uint32_t)r->tot[p] << (4 * p);
  if (r->address != (address & 0x7FFF) || r->hitmap != (hitmap & 0xFF) || packed != (uint32_t)tots) {
    snprintf(text, sizeof text, "self-check: chip %d fragment %d record %d unpacked as %04x/%02x/%08x, sent %04x/%02x/%08x",
             f->chip, handle, index, r->address, r->hitmap, packed, address, hitmap, (uint32_t)tots);
    model_error(text, NULL);
  }
}

int gm_fragment_crc_error(int handle) { return fragments[handle].crc_error; }
int gm_fragment_records(int handle) { return fragments[handle].record_count; }

/* Filter */

static int filter_record(const epoch_config_t *config, int chip, const record_t *in, record_t *out) {
  uint8_t mask = 0;
  for (int e = 0; e < CAM_ENTRIES; e++) {
    uint32_t entry = config->cam[chip][e];
    if ((entry >> 31) && (entry & 0x7FFF) == in->address) mask |= (uint8_t)((entry >> 16) & 0xFF);
  }
  *out = *in;
  out->hitmap = in->hitmap & (uint8_t)~mask;
  int threshold = config->filter & 0xF;
  for (int pixel = 0; pixel < 8; pixel++) {
    if (!((out->hitmap >> pixel) & 1)) {
      out->tot[pixel] = 0;
      continue;
    }
    if (out->tot[pixel] < threshold) {
      out->hitmap &= (uint8_t)~(1u << pixel);
      out->tot[pixel] = 0;
    }
  }
  return out->hitmap != 0;
}

/* Event prediction */

enum { OUT_BOUND = 1, OUT_MISSING = 2, OUT_QUARANTINED = 4, OUT_BOUND_TRUNCATED = 8 };

typedef struct {
  int allowed;
  int fragment;
  record_t *survivors;
  int survivor_count;
  int cap_truncated;
  int masked;
  int crc_error;
  int lockloss_truncated;
  int prefix_allowed;
  int timeout_certain;
} chip_prediction_t;

static int chip_quarantine_state(int chip, cycle_t cycle, int *near) {
  health_t *h = &health[chip];
  int state = 0;
  *near = 0;
  for (int q = 0; q < h->count; q++) {
    cycle_t start_low = h->quarantine[q].low, start_high = h->quarantine[q].high;
    cycle_t end_low = h->rejoin[q].low, end_high = h->rejoin[q].high;
    if (cycle >= start_high && cycle < end_low) state = 1;
    if ((cycle >= start_low && cycle < start_high) || (cycle >= end_low && cycle < end_high))
      *near = 1;
  }
  if (h->chip_reset) *near = 1;
  return state;
}

static void predict_chip(int accept_index, int chip, chip_prediction_t *p) {
  accept_t *a = &accepts[accept_index];
  const epoch_config_t *config = &epochs[a->epoch];
  memset(p, 0, sizeof *p);
  p->fragment = -1;
  int near = 0;
  int quarantined_at_allocation = chip_quarantine_state(chip, a->cycle, &near);
  if (quarantined_at_allocation || near) p->allowed = OUT_QUARANTINED;
  if (near) p->allowed |= OUT_MISSING | OUT_BOUND | OUT_BOUND_TRUNCATED;

  /* First header of this chip that extends to this entry */
  int first = -1, later_bind = -1;
  for (int i = 0; i < fragment_count; i++) {
    fragment_t *f = &fragments[i];
    if (f->chip != chip || f->header_lost || f->header_cycle < 0) continue;
    if (f->extended_index == accept_index && first < 0) first = i;
    if (f->extended_index > accept_index && later_bind < 0 && accepts[f->extended_index].status != ACCEPT_REJECTED)
      later_bind = i;
  }

  int normal = 0;
  if (first >= 0) {
    fragment_t *f = &fragments[first];
    p->fragment = first;
    cycle_t h = f->header_cycle;
    int bindable = f->bcid == a->bcid;
    if (h + HEADER_MAX < a->deadline && bindable) normal |= OUT_BOUND;
    else if (h + HEADER_MIN >= a->deadline || !bindable) normal |= OUT_MISSING;
    else normal |= OUT_BOUND | OUT_MISSING;
    if (later_bind >= 0 && fragments[later_bind].header_cycle < h) normal = OUT_MISSING;
    if (normal & OUT_BOUND) {
      /* Deadline or quarantine cut the fragment before its trailer */
      if (!f->records) parse_fragment(f);
      if (f->trailer_cycle < 0 || f->trailer_cycle + TRAILER_SETTLE >= a->deadline)
        p->prefix_allowed = 1;
      p->survivors = (record_t *)calloc(f->record_count + 1, sizeof(record_t));
      int cap = (config->filter >> 16) & 0xFFF;
      for (int r = 0; r < f->record_count; r++) {
        record_t out;
        if (!filter_record(config, chip, &f->records[r], &out)) {
          p->masked++;
          continue;
        }
        if (p->survivor_count >= cap) {
          p->cap_truncated++;
          continue;
        }
        p->survivors[p->survivor_count++] = out;
      }
      p->crc_error = f->crc_error;
      p->lockloss_truncated = f->lockloss != LOCKLOSS_NONE;
      if (!strict_truncation[chip]) p->prefix_allowed = 1;
    }
  } else {
    normal = OUT_MISSING;
  }
  /* Timed out unless a later fragment was surely bound before the deadline */
  p->timeout_certain = first < 0 && (later_bind < 0 || fragments[later_bind].header_cycle + HEADER_MIN >= a->deadline);

  /* Quarantine while waiting or bound */
  health_t *hh = &health[chip];
  int quarantine_first = 0;
  for (int q = 0; q < hh->count; q++) {
    cycle_t ql = hh->quarantine[q].low, qh = hh->quarantine[q].high;
    if (a->cycle >= ql) continue;
    if (ql >= a->deadline) continue;
    if (first < 0) {
      /* Waiting until the deadline */
      p->allowed |= OUT_QUARANTINED;
      if (qh < a->deadline) quarantine_first = 1;
      else near = 1;
      continue;
    }
    cycle_t h = fragments[first].header_cycle;
    cycle_t finish = fragments[first].trailer_cycle >= 0 ? fragments[first].trailer_cycle + TRAILER_SETTLE : a->deadline;
    /* The chip waits until its header binds or the deadline passes, whichever is first */
    cycle_t waiting_low = h + HEADER_MIN < a->deadline ? h + HEADER_MIN : a->deadline;
    cycle_t waiting_high = h + HEADER_MAX < a->deadline ? h + HEADER_MAX : a->deadline;
    if (ql <= waiting_high) p->allowed |= OUT_QUARANTINED;
    if (qh < waiting_low) quarantine_first = 1;
    else if (ql <= waiting_high) near = 1;
    if (ql <= finish && qh >= h + HEADER_MIN) {
      p->allowed |= OUT_BOUND_TRUNCATED;
      p->prefix_allowed = 1;
      near = 1;
    }
  }
  if (!quarantined_at_allocation || near) p->allowed |= normal;
  if (quarantine_first && !near) p->allowed = OUT_QUARANTINED;
  int in_reset = hh->chip_reset;
  for (int w = 0; w < hh->chip_reset_count; w++) {
    cycle_t start = hh->chip_reset_window[w].low, end = hh->chip_reset_window[w].high;
    if (a->cycle <= end && a->deadline >= start) in_reset = 1;
  }
  if (in_reset || (loose_counters[chip] && near)) {
    p->allowed |= OUT_MISSING;
    if (p->allowed & OUT_BOUND) p->prefix_allowed = 1;
  }
}

static void put_bits(uint32_t *words, int *bit, uint32_t value, int width) {
  for (int i = 0; i < width; i++) {
    if ((value >> i) & 1) words[*bit / 32] |= 1u << (*bit % 32);
    (*bit)++;
  }
}

static int encode_records(const record_t *records, int count, uint32_t *words) {
  int bit = 0;
  for (int r = 0; r < count; r++) {
    put_bits(words, &bit, records[r].address, 15);
    put_bits(words, &bit, records[r].hitmap, 8);
    for (int pixel = 0; pixel < 8; pixel++)
      if ((records[r].hitmap >> pixel) & 1) put_bits(words, &bit, records[r].tot[pixel], 4);
  }
  return (bit + 31) / 32;
}

static uint32_t packet_crc(const uint32_t *words, int count) {
  uint8_t *buffer = (uint8_t *)malloc(4 * count + 1);
  for (int w = 0; w < count; w++)
    for (int k = 0; k < 4; k++) buffer[4 * w + k] = (uint8_t)(words[w] >> (8 * k));
  uint32_t crc = gm_zlib_crc32(buffer, 4 * count);
  free(buffer);
  return crc;
}

unsigned gm_crc32_words(const svOpenArrayHandle words, int count) {
  uint32_t *copy = (uint32_t *)malloc(4 * count + 4);
  for (int i = 0; i < count; i++) copy[i] = *(uint32_t *)svGetArrElemPtr1(words, i);
  uint32_t crc = packet_crc(copy, count);
  free(copy);
  return crc;
}

unsigned gm_crc32_bytes(const svOpenArrayHandle bytes, int count) {
  uint8_t *copy = (uint8_t *)malloc(count + 1);
  for (int i = 0; i < count; i++) copy[i] = *(uint8_t *)svGetArrElemPtr1(bytes, i);
  uint32_t crc = gm_zlib_crc32(copy, count);
  free(copy);
  return crc;
}

/* Counters for one chip's part of a resolved event */
static void account_chip(const accept_t *a, int chip, const chip_prediction_t *p, int outcome, int kept,
                         int flags) {
  /* When each count can happen: the deadline, or the fragment's reception */
  cycle_t first = a->deadline - 1, last = a->deadline + 4;
  if (outcome == OUT_MISSING) count_span(chip, C_TIMEOUTS, p->timeout_certain, 1, first, last);
  if (p->fragment >= 0) {
    fragment_t *f = &fragments[p->fragment];
    first = f->header_cycle;
    last = (f->trailer_cycle >= 0 ? f->trailer_cycle : a->deadline) + TRAILER_SETTLE;
  }
  if ((outcome & (OUT_BOUND | OUT_BOUND_TRUNCATED)) && (flags & 4))
    count_span(chip, C_FRAGMENTS_TRUNCATED, 1, 1, first, last);
  if (p->fragment >= 0) {
    fragment_t *f = &fragments[p->fragment];
    if (outcome & (OUT_BOUND | OUT_BOUND_TRUNCATED)) {
      int filtered_out = p->masked;
      int survivors = p->survivor_count + p->cap_truncated;
      count_span(chip, C_REGIONS_MASKED, filtered_out, filtered_out, first, last);
      count_span(chip, C_REGIONS_TRUNCATED, survivors - kept, survivors - kept, first, last);
      if (after_clear(first)) regions_kept[chip].low += kept;
      if (after_clear(last)) regions_kept[chip].high += kept;
      f->decided = 1;
    }
  }
}

/* Error correction */

/* Double errors whose read the testbench saw, waiting for the event that shows them. A buffer
   word is found by its stored words and a link entry by the first buffer word of its page,
   because the testbench cannot tell from the SRAMs alone which fragment a page holds. */
#define MAX_DOUBLES 4096
typedef struct {
  int kind;
  uint32_t value[4];
  uint32_t mask[4];
  int entry, chip;
  cycle_t read_cycle;
  int used;
  int acted;
  int uplink;
} ecc_double_t;

/* A link entry is decoded only where its chain goes on, so a link entry read with a single
   error is followed like a double one, to learn whether it counts. Single errors in buffer
   words and descriptors are followed only where the testbench asks, to learn which uplink's
   event took them. */
enum { DOUBLE_BUFFER, DOUBLE_LINK, DOUBLE_DESCRIPTOR, SINGLE_LINK, SINGLE_BUFFER, SINGLE_DESCRIPTOR };

static ecc_double_t ecc_doubles[MAX_DOUBLES];

static ecc_double_t *new_double(int kind, long long cycle) {
  if (ecc_double_count >= MAX_DOUBLES) {
    model_error("too many double errors to follow", NULL);
    return NULL;
  }
  ecc_double_t *e = &ecc_doubles[ecc_double_count++];
  memset(e, 0, sizeof *e);
  e->kind = kind;
  e->read_cycle = cycle;
  e->uplink = -1;
  return e;
}

/* Every buffer word of the fragments that went out, as the writer stored it: four payload words,
   or the one to three of a fragment's partial last word. A partial last word is never read,
   because the descriptor carries its payload words, so the testbench asks here where a flipped
   word lay once its event is out. Stale partial words stay unread in the SRAM and can be flipped
   long after their event, so the words are kept across resets. The SRAM holds 2048 buffer words,
   so a ring of the latest 2^20 is plenty and bounds the memory of long runs. */
typedef struct {
  uint32_t value[4];
  int lanes;
  uint32_t id;
  int uplink;
} stored_word_t;

#define MAX_STORED_WORDS (1 << 20)
static stored_word_t *stored_words;
static int stored_word_count, stored_word_next, stored_word_room;

static void remember_stored_words(const uint32_t *payload, int words, uint32_t id, int uplink) {
  for (int g = 0; 4 * g < words; g++) {
    if (stored_word_next == stored_word_room && stored_word_room < MAX_STORED_WORDS) {
      stored_word_room = stored_word_room ? 2 * stored_word_room : 4096;
      stored_words = (stored_word_t *)realloc(stored_words, stored_word_room * sizeof *stored_words);
    }
    if (stored_word_next == MAX_STORED_WORDS) stored_word_next = 0;
    stored_word_t *s = &stored_words[stored_word_next++];
    if (stored_word_count < stored_word_next) stored_word_count = stored_word_next;
    memset(s, 0, sizeof *s);
    s->lanes = words - 4 * g < 4 ? words - 4 * g : 4;
    memcpy(s->value, payload + 4 * g, s->lanes * sizeof *payload);
    s->id = id;
    s->uplink = uplink;
  }
}

/* 1 where the word is a full word of a fragment that went out, 2 where it fits only the partial
   last word of one (its first lanes), 0 where no fragment shown holds it */
static int stored_word_place(const uint32_t *value, uint32_t *id, int *uplink) {
  for (int full = 1; full >= 0; full--) {
    for (int i = 0; i < stored_word_count; i++) {
      stored_word_t *s = &stored_words[i];
      if ((s->lanes == 4) != full || memcmp(s->value, value, s->lanes * sizeof *value) != 0) continue;
      *id = s->id;
      *uplink = s->uplink;
      return full ? 1 : 2;
    }
  }
  return 0;
}

int gm_ecc_buffer_place(const svOpenArrayHandle value, unsigned int *id, int *uplink) {
  uint32_t lanes[4];
  uint32_t found_id = 0;
  int found_uplink = -1;
  for (int l = 0; l < 4; l++) lanes[l] = *(uint32_t *)svGetArrElemPtr1(value, l);
  int place = stored_word_place(lanes, &found_id, &found_uplink);
  *id = found_id;
  *uplink = found_uplink;
  return place;
}

/* A buffer word with two flipped bits in one codeword was read. value holds the four uplink
   words it was written with and mask the flipped bits of each. */
void gm_ecc_buffer_double(const svOpenArrayHandle value, const svOpenArrayHandle mask, long long cycle) {
  ecc_double_t *e = new_double(DOUBLE_BUFFER, cycle);
  if (!e) return;
  for (int l = 0; l < 4; l++) {
    e->value[l] = *(uint32_t *)svGetArrElemPtr1(value, l);
    e->mask[l] = *(uint32_t *)svGetArrElemPtr1(mask, l);
  }
}

/* A flipped link entry was read. first holds the first buffer word of its page, by which the
   event finds the fragment and tells whether its chain goes on. Returns an id for
   gm_ecc_link_outcome. */
int gm_ecc_link_read(const svOpenArrayHandle first, int is_double, long long cycle) {
  ecc_double_t *e = new_double(is_double ? DOUBLE_LINK : SINGLE_LINK, cycle);
  if (!e) return -1;
  for (int l = 0; l < 4; l++) e->value[l] = *(uint32_t *)svGetArrElemPtr1(first, l);
  return (int)(e - ecc_doubles);
}

/* -1 while no event has shown the link entry's fragment, else whether its chain went on past
   the page, so that the decode counted */
int gm_ecc_link_outcome(int id) {
  if (id < 0 || id >= ecc_double_count || !ecc_doubles[id].used) return -1;
  return ecc_doubles[id].acted;
}

void gm_ecc_descriptor_double(int entry, int chip, long long cycle) {
  ecc_double_t *e = new_double(DOUBLE_DESCRIPTOR, cycle);
  if (!e) return;
  e->entry = entry;
  e->chip = chip;
}

/* A buffer word with a corrected error was read, value as for a double error */
void gm_ecc_buffer_single(const svOpenArrayHandle value, long long cycle) {
  ecc_double_t *e = new_double(SINGLE_BUFFER, cycle);
  if (!e) return;
  for (int l = 0; l < 4; l++) e->value[l] = *(uint32_t *)svGetArrElemPtr1(value, l);
}

void gm_ecc_descriptor_single(int entry, int chip, long long cycle) {
  ecc_double_t *e = new_double(SINGLE_DESCRIPTOR, cycle);
  if (!e) return;
  e->entry = entry;
  e->chip = chip;
}

/* Followed errors of one kind (-1 for all) that an event on the uplink showed */
int gm_ecc_flips_shown(int uplink, int kind) {
  int shown = 0;
  for (int i = 0; i < ecc_double_count; i++)
    shown += ecc_doubles[i].used && ecc_doubles[i].uplink == uplink && (kind < 0 || ecc_doubles[i].kind == kind);
  return shown;
}

/* Double errors that no event has shown yet */
int gm_ecc_doubles_unseen(void) {
  int unseen = 0;
  char text[240];
  for (int i = 0; i < ecc_double_count; i++) {
    ecc_double_t *e = &ecc_doubles[i];
    if (e->used) continue;
    unseen++;
    if (e->kind == SINGLE_LINK) {
      snprintf(text, sizeof text, "link entry read at cycle %lld with a single error: no event showed its page (word 0x%08x)",
               (long long)e->read_cycle, e->value[0]);
      model_error(text, NULL);
      continue;
    }
    uint32_t id;
    int uplink;
    if ((e->kind == SINGLE_BUFFER || e->kind == DOUBLE_BUFFER) && stored_word_place(e->value, &id, &uplink) == 2) {
      snprintf(text, sizeof text, "buffer word read at cycle %lld with a %s error is the partial last word of a fragment of L1 ID 0x%08x on uplink %d, which is never read",
               (long long)e->read_cycle, e->kind == SINGLE_BUFFER ? "single" : "double", id, uplink);
      model_error(text, NULL);
      continue;
    }
    if (e->kind == SINGLE_BUFFER || e->kind == SINGLE_DESCRIPTOR) {
      snprintf(text, sizeof text, "%s read at cycle %lld with a single error (entry %d chip %d, word 0x%08x) shown by no event",
               e->kind == SINGLE_BUFFER ? "buffer word" : "descriptor", (long long)e->read_cycle, e->entry, e->chip,
               e->value[0]);
      model_error(text, NULL);
      continue;
    }
    snprintf(text, sizeof text, "double error of kind %d read at cycle %lld (entry %d chip %d, word 0x%08x) shown by no event",
             e->kind, (long long)e->read_cycle, e->entry, e->chip, e->value[0]);
    model_error(text, NULL);
  }
  return unseen;
}

static ecc_double_t *descriptor_flip(int kind, int entry, int chip, cycle_t cycle) {
  for (int i = 0; i < ecc_double_count; i++) {
    ecc_double_t *e = &ecc_doubles[i];
    if (!e->used && e->kind == kind && e->entry == entry && e->chip == chip && e->read_cycle <= cycle) return e;
  }
  return NULL;
}

/* Applies the double errors read so far to a fragment's payload, returns whether any did */
static int apply_payload_doubles(uint32_t *payload, int words, cycle_t cycle, int uplink) {
  int corrupted = 0;
  for (int i = 0; i < ecc_double_count; i++) {
    ecc_double_t *e = &ecc_doubles[i];
    if (e->used || (e->kind != DOUBLE_BUFFER && e->kind != SINGLE_BUFFER) || e->read_cycle > cycle) continue;
    /* Full words only: a partial last word is never read, its payload words come from the
       descriptor */
    for (int g = 0; 4 * g + 4 <= words; g++) {
      int same = 1;
      for (int l = 0; l < 4; l++) same &= payload[4 * g + l] == e->value[l];
      if (!same) continue;
      e->used = 1;
      e->uplink = uplink;
      if (e->kind == SINGLE_BUFFER) break;
      for (int l = 0; l < 4; l++) payload[4 * g + l] ^= e->mask[l];
      corrupted = 1;
      break;
    }
  }
  /* Pages of 16 words: the walk stops on the page whose link entry failed. The entry of the
     last page is not decoded, also where that page holds only a partial last word. */
  for (int i = 0; i < ecc_double_count; i++) {
    ecc_double_t *e = &ecc_doubles[i];
    if (e->used || (e->kind != DOUBLE_LINK && e->kind != SINGLE_LINK) || e->read_cycle > cycle) continue;
    for (int page = 0; 16 * page < words; page++) {
      int same = 1;
      for (int l = 0; l < 4 && 16 * page + l < words; l++) same &= payload[16 * page + l] == e->value[l];
      if (!same) continue;
      e->used = 1;
      e->uplink = uplink;
      e->acted = 16 * (page + 1) < words;
      if (e->acted && e->kind == DOUBLE_LINK) {
        /* Only full buffer words become zero words, and only their loss corrupts the
           fragment. A partial last word comes from the descriptor (specification, Error
           correction). */
        for (int w = 16 * (page + 1); w < 4 * (words / 4); w++) {
          payload[w] = 0;
          corrupted = 1;
        }
      }
      break;
    }
  }
  return corrupted;
}

/* Counters of a bound fragment whose records never reach the uplink, because its descriptor
   failed or its event was discarded: only its received regions are known */
static void account_unseen_fragment(const accept_t *a, int chip, const chip_prediction_t *p) {
  fragment_t *f = &fragments[p->fragment];
  cycle_t first = f->header_cycle;
  cycle_t last = (f->trailer_cycle >= 0 ? f->trailer_cycle : a->deadline) + TRAILER_SETTLE;
  int prefix = p->prefix_allowed;
  int kept_low = prefix ? 0 : p->survivor_count, kept_high = p->survivor_count;
  int all = p->survivor_count + p->cap_truncated;
  int cut_surely = p->cap_truncated || p->lockloss_truncated;
  count_span(chip, C_REGIONS_MASKED, p->masked, p->masked, first, last);
  count_span(chip, C_REGIONS_TRUNCATED, all - kept_high, all - kept_low, first, last);
  count_span(chip, C_FRAGMENTS_TRUNCATED, cut_surely, cut_surely || prefix, first, last);
  if (after_clear(first)) regions_kept[chip].low += kept_low;
  if (after_clear(last)) regions_kept[chip].high += kept_high;
  f->decided = 1;
}

/* A trigger whose event was discarded, or may have been. Where it had an entry its chips bound
   their fragments as usual, and the kept regions of a discarded event count as kept. Where it
   may have been rejected instead, each fragment may also have been dropped as unmatched, which
   the ending counts for every fragment that no event decided. */
static void account_discarded(int index, int surely_entry) {
  accept_t *a = &accepts[index];
  if (a->discard_counted) return;
  a->discard_counted = 1;
  for (int chip = 0; chip < NUM_CHIPS; chip++) {
    chip_prediction_t p;
    predict_chip(index, chip, &p);
    int bound = (p.allowed & (OUT_BOUND | OUT_BOUND_TRUNCATED)) && p.survivors;
    int bound_surely = bound && surely_entry && !(p.allowed & (OUT_MISSING | OUT_QUARANTINED));
    if (bound_surely) {
      account_unseen_fragment(a, chip, &p);
    } else if (bound) {
      fragment_t *f = &fragments[p.fragment];
      cycle_t first = f->header_cycle;
      cycle_t last = (f->trailer_cycle >= 0 ? f->trailer_cycle : a->deadline) + TRAILER_SETTLE;
      count_span(chip, C_REGIONS_TRUNCATED, 0, p.survivor_count + p.cap_truncated, first, last);
      count_span(chip, C_FRAGMENTS_TRUNCATED, 0, 1, first, last);
      if (after_clear(last)) regions_kept[chip].high += p.survivor_count;
      f->maybe_bound = 1;
    }
    if (p.allowed & OUT_MISSING) {
      int timeout_surely = surely_entry && p.allowed == OUT_MISSING && p.timeout_certain;
      count_span(chip, C_TIMEOUTS, timeout_surely, 1, a->deadline - 1, a->deadline + 4);
    }
    free(p.survivors);
  }
}

/* The scoreboard hands over an event packet. We check which outcomes it
   shows per chip, then build the expected packet from the allowed outcome
   that is closest to it. Returns the expected length. */
/* Triggers of an uplink that its events passed over were rejected, or discarded where the
   uplink was disabled since */
static void pass_over(int uplink, int end) {
  char text[200];
  for (int i = uplink_seen_next[uplink]; i < end; i++) {
    accept_t *a = &accepts[i];
    if (a->uplink != uplink || a->resolved) continue;
    a->resolved = 1;
    if (discard_possible(uplink, a->cycle)) {
      a->status = ACCEPT_MISSED;
      account_discarded(i, a->outstanding < TABLE_ENTRIES);
      continue;
    }
    a->status = ACCEPT_REJECTED;
    if (a->outstanding < TABLE_ENTRIES) {
      snprintf(text, sizeof text, "L1 ID 0x%08x has no event on uplink %d, but at most %d entries were open at its accept",
               a->id, uplink, a->outstanding);
      model_error(text, NULL);
    }
  }
  if (end > uplink_seen_next[uplink]) uplink_seen_next[uplink] = end;
}

/* Uplink that the model gives an accepted trigger, or -1 */
int gm_uplink_of(int id) {
  int index = accept_by_id((uint32_t)id);
  return index < 0 ? -1 : accepts[index].uplink;
}

/* An event packet cut by a disable: the event is surely discarded */
void gm_event_cut(int id, int uplink) {
  int index = accept_by_id((uint32_t)id);
  char text[160];
  if (index < 0 || index < uplink_seen_next[uplink] || accepts[index].uplink != uplink || accepts[index].resolved) {
    snprintf(text, sizeof text, "cut event packet of L1 ID 0x%08x on uplink %d is no open event of that uplink",
             (uint32_t)id, uplink);
    model_error(text, NULL);
    return;
  }
  pass_over(uplink, index);
  accepts[index].status = ACCEPT_DISCARDED;
  accepts[index].resolved = 1;
  account_discarded(index, 1);
  uplink_seen_next[uplink] = index + 1;
}

/* The last event that gm_expect_event took: its deadline, and for each chip the handle of the
   fragment it carries, or -1 where the chip ended missing or quarantined. The testbench's wait
   check takes the trailer edges of these fragments. */
static cycle_t event_deadline = -1;
static int event_fragment[NUM_CHIPS] = {-1, -1, -1, -1};

long long gm_event_deadline(void) { return event_deadline; }
int gm_event_fragment(int chip) { return chip >= 0 && chip < NUM_CHIPS ? event_fragment[chip] : -1; }

/* Table entry of an accepted trigger: the accepts before it that were not rejected. With one
   uplink the events arrive in order and are simply counted. */
static int table_entry(int index) {
  if (uplinks_built == 1) return (int)(events_taken % TABLE_ENTRIES);
  int64_t before = 0;
  for (int i = 0; i < index; i++) before += accepts[i].status != ACCEPT_REJECTED;
  return (int)(before % TABLE_ENTRIES);
}

int gm_expect_event(const svOpenArrayHandle actual_handle, int actual_length,
                    const svOpenArrayHandle expected_handle, long long cycle, int uplink) {
  uint32_t *actual = (uint32_t *)calloc(actual_length + 8, sizeof(uint32_t));
  for (int i = 0; i < actual_length; i++) actual[i] = *(uint32_t *)svGetArrElemPtr1(actual_handle, i);
  char text[256];
  uint32_t id = actual_length > 1 ? actual[1] : 0;
  int index = accept_by_id(id);
  event_deadline = -1;
  for (int chip = 0; chip < NUM_CHIPS; chip++) event_fragment[chip] = -1;
  int next = uplink_seen_next[uplink];
  while (next < accept_count && accepts[next].uplink != uplink) next++;
  if (index < 0 || index < uplink_seen_next[uplink] || accepts[index].resolved) {
    snprintf(text, sizeof text, "event L1 ID 0x%08x on uplink %d is no open accepted trigger (next expected 0x%08x)",
             id, uplink, next < accept_count ? accepts[next].id : 0);
    model_error(text, NULL);
    free(actual);
    return 0;
  }
  if (accepts[index].uplink != uplink) {
    snprintf(text, sizeof text, "event L1 ID 0x%08x on uplink %d, its map names uplink %d", id, uplink,
             accepts[index].uplink);
    model_error(text, NULL);
    free(actual);
    return 0;
  }

  pass_over(uplink, index);
  uplink_seen_next[uplink] = index + 1;
  accept_t *a = &accepts[index];
  a->status = ACCEPT_TAKEN;
  a->resolved = 1;
  event_deadline = a->deadline;

  uint32_t expected[16384];
  memset(expected, 0, sizeof expected);
  int length = 3;
  expected[1] = a->id;
  expected[2] = a->bcid;
  int entry = ecc_double_count > 0 ? table_entry(index) : 0;
  events_taken++;
  uint32_t corrupted = 0;

  /* Walk the actual packet's fragment headers alongside */
  int actual_position = 3;
  for (int chip = 0; chip < NUM_CHIPS; chip++) {
    chip_prediction_t p;
    predict_chip(index, chip, &p);
    uint32_t actual_header = actual_position < actual_length ? actual[actual_position] : 0;
    int actual_flags = (actual_header >> 25) & 0x1F;
    int actual_kept = (actual_header >> 13) & 0xFFF;
    int actual_words = actual_header & 0x1FFF;
    actual_position += 1 + actual_words;

    int present = actual_flags & 1, truncated = (actual_flags >> 2) & 1, quarantined = (actual_flags >> 4) & 1;
    if (getenv("GLD_MODEL_DEBUG"))
      fprintf(stdout, "model: L1 ID 0x%08x chip %d accept %lld allowed %d fragment %d (header %lld) survivors %d prefix %d quarantines %d\n",
              a->id, chip, (long long)a->cycle, p.allowed, p.fragment,
              p.fragment >= 0 ? (long long)fragments[p.fragment].header_cycle : -1LL, p.survivor_count,
              p.prefix_allowed, health[chip].count);
    if (getenv("GLD_MODEL_DEBUG") && health[chip].count) fprintf(stdout, "model: quarantine %lld to %lld\n", (long long)health[chip].quarantine[0].low, (long long)health[chip].quarantine[0].high);
    int outcome;
    if (present && (p.allowed & (OUT_BOUND | OUT_BOUND_TRUNCATED)) && p.survivors)
      outcome = truncated && !(p.cap_truncated || p.lockloss_truncated) &&
                        ((p.allowed & OUT_BOUND_TRUNCATED) || p.prefix_allowed)
                    ? OUT_BOUND_TRUNCATED
                    : OUT_BOUND;
    else if (!present && quarantined && (p.allowed & OUT_QUARANTINED))
      outcome = OUT_QUARANTINED;
    else if (!present && !quarantined && (p.allowed & OUT_MISSING))
      outcome = OUT_MISSING;
    else if (p.allowed & OUT_BOUND)
      outcome = OUT_BOUND;
    else if (p.allowed & OUT_QUARANTINED)
      outcome = OUT_QUARANTINED;
    else
      outcome = OUT_MISSING;
    if ((outcome & (OUT_BOUND | OUT_BOUND_TRUNCATED)) && !p.survivors) outcome = OUT_MISSING;
    if (outcome & (OUT_BOUND | OUT_BOUND_TRUNCATED)) event_fragment[chip] = p.fragment;

    int kept = 0, flags = 0;
    uint32_t payload[8192];
    memset(payload, 0, sizeof payload);
    int words = 0;
    ecc_double_t *corrected_descriptor = descriptor_flip(SINGLE_DESCRIPTOR, entry, chip, cycle);
    if (corrected_descriptor) {
      corrected_descriptor->used = 1;
      corrected_descriptor->uplink = uplink;
      if (!(outcome & (OUT_BOUND | OUT_BOUND_TRUNCATED))) {
        snprintf(text, sizeof text, "L1 ID 0x%08x: descriptor of entry %d chip %d was read, but the chip is not done",
                 a->id, entry, chip);
        model_error(text, NULL);
      }
    }
    ecc_double_t *lost_descriptor = descriptor_flip(DOUBLE_DESCRIPTOR, entry, chip, cycle);
    if (lost_descriptor) {
      /* A descriptor is written only when its chip is done */
      lost_descriptor->used = 1;
      lost_descriptor->uplink = uplink;
      corrupted |= 1u << chip;
      if (p.allowed & (OUT_BOUND | OUT_BOUND_TRUNCATED) && p.survivors) {
        event_fragment[chip] = p.fragment;
        account_unseen_fragment(a, chip, &p);
      } else {
        snprintf(text, sizeof text, "L1 ID 0x%08x: descriptor of entry %d chip %d read with a double error, but the chip cannot be done",
                 a->id, entry, chip);
        model_error(text, NULL);
      }
      expected[2] |= 1u << (12 + 5 * chip);
      expected[length++] = ((uint32_t)chip << 30) | (1u << 25);
      free(p.survivors);
      continue;
    }
    if (outcome & (OUT_BOUND | OUT_BOUND_TRUNCATED)) {
      kept = p.survivor_count;
      int prefix_ok = p.prefix_allowed || outcome == OUT_BOUND_TRUNCATED;
      if (prefix_ok && actual_kept < kept) kept = actual_kept;
      int cut = kept < p.survivor_count || p.cap_truncated || p.lockloss_truncated || outcome == OUT_BOUND_TRUNCATED;
      flags = 1 | (cut ? 4 : 0) | (p.crc_error ? 8 : 0);
      words = encode_records(p.survivors, kept, payload);
      remember_stored_words(payload, words, a->id, uplink);
      if (apply_payload_doubles(payload, words, cycle, uplink)) corrupted |= 1u << chip;
    } else if (outcome == OUT_QUARANTINED) {
      flags = 2 | 16;
    } else {
      flags = 2;
    }
    account_chip(a, chip, &p, outcome, kept, flags);
    expected[2] |= (uint32_t)flags << (12 + 5 * chip);
    expected[length++] = ((uint32_t)chip << 30) | ((uint32_t)flags << 25) | ((uint32_t)kept << 13) | (uint32_t)words;
    for (int w = 0; w < words; w++) expected[length++] = payload[w];
    free(p.survivors);
  }
  for (int chip = 0; chip < NUM_CHIPS; chip++)
    if (((corrupted >> chip) & 1) && after_clear(cycle)) count(chip, C_FRAGMENTS_CORRUPTED, 1, 1);
  length += 2;
  expected[0] = (1u << 28) | (uint32_t)length;
  expected[length - 2] = (corrupted << 16) | (uint32_t)length;
  expected[length - 1] = packet_crc(expected, length - 1);
  for (int i = 0; i < length; i++) *(uint32_t *)svGetArrElemPtr1(expected_handle, i) = expected[i];
  /* The testbench holds the uplink around a clear in traffic, so no packet straddles it */
  if (after_clear(cycle)) {
    events_sent[uplink]++;
    event_words[uplink] += length;
  }
  events_since_reset[uplink]++;
  free(actual);
  return length;
}

/* Event counts of a status packet, words 3 and 4: they hold the values of the cycle in which the
   packet became due, so they are at most the events seen by its last word. They never fall on one
   uplink. Across uplinks they can, because a status packet that the old owner started before a
   move of MONITOR can arrive after a newer one on the new owner. The scoreboard calls
   gm_monitor_start for each monitoring packet just before it hands over the counts. */
int gm_status_events(int uplink_count, const svOpenArrayHandle counts_handle, long long cycle) {
  int errors = 0;
  int64_t *last = status_events[monitor_uplink];
  for (int u = 0; u < uplink_count && u < NUM_UPLINKS; u++) {
    int64_t count = *(uint32_t *)svGetArrElemPtr1(counts_handle, u);
    if (count > events_since_reset[u] || count < last[u]) {
      char text[240];
      snprintf(text, sizeof text, "cycle %lld: status packet on uplink %d says %lld events sent on uplink %d, %lld sent since reset, %lld in the last status packet on that uplink",
               cycle, monitor_uplink, (long long)count, u, (long long)events_since_reset[u], (long long)last[u]);
      model_error(text, NULL);
      errors++;
    }
    last[u] = count;
  }
  return errors;
}

/* Ending: fragments that were never bound, and counter checks */

static int range_check(const char *name, int chip, int64_t seen, range_t expected) {
  if (seen >= expected.low && seen <= expected.high) return 0;
  char text[200];
  snprintf(text, sizeof text, "chip %d %s is %lld, expected %lld to %lld", chip, name, (long long)seen,
           (long long)expected.low, (long long)expected.high);
  model_error(text, NULL);
  return 1;
}

static range_t dropped_fragments[NUM_CHIPS];

/* Counts each fragment's fate once every event is resolved */
static void settle_fragments(range_t counters[NUM_CHIPS][NUM_CHIP_COUNTERS], range_t received[NUM_CHIPS]) {
  for (int i = fragment_counter_start; i < fragment_count; i++) {
    fragment_t *f = &fragments[i];
    int chip = f->chip;
    if (!f->has_trailer && f->lockloss == LOCKLOSS_NONE && f->header_cycle < 0) continue;
    range_t *c = counters[chip];
    if (f->header_lost) {
      /* Header discarded while hunting: only the trailer is seen */
      continue;
    }
    /* Everything a fragment counts falls between its header and shortly after its trailer */
    cycle_t last = (f->trailer_cycle >= 0 ? f->trailer_cycle : f->header_cycle) + TRAILER_SETTLE;
    int surely = after_clear(f->header_cycle), possibly = after_clear(last);
    if (!possibly) continue;
    if (surely) received[chip].low += f->record_count;
    received[chip].high += f->record_count;
    if (f->crc_error) { c[C_CRC_ERRORS].low += surely; c[C_CRC_ERRORS].high++; }
    if (f->decided) continue;
    if (f->lockloss != LOCKLOSS_NONE) { c[C_FRAGMENTS_TRUNCATED].low += surely; c[C_FRAGMENTS_TRUNCATED].high++; }
    dropped_fragments[chip].low += surely && !f->maybe_bound;
    dropped_fragments[chip].high++;
    /* Not bound: every received record is dropped, or masked first */
    int64_t n = f->record_count;
    c[C_REGIONS_DROPPED].high += n;
    c[C_REGIONS_MASKED].high += n;
    c[C_FRAGMENTS_LATE].high++;
    c[C_FRAGMENTS_UNMATCHED].high++;
    c[C_FRAGMENTS_DUPLICATE].high++;
    c[C_FRAGMENTS_DESYNC].high++;
    c[C_FRAGMENTS_QUARANTINED].high++;
  }
}

/* Values are read by the testbench once the block is idle. Returns the
   number of mismatches. */
int gm_check_chip_counters(int chip, const svOpenArrayHandle values_handle) {
  int64_t seen[NUM_CHIP_COUNTERS];
  for (int i = 0; i < NUM_CHIP_COUNTERS; i++) seen[i] = *(uint32_t *)svGetArrElemPtr1(values_handle, i);
  static range_t counters[NUM_CHIPS][NUM_CHIP_COUNTERS];
  range_t received[NUM_CHIPS];

  /* Triggers still open at the end may have been discarded */
  for (int i = accept_counter_start; i < accept_count; i++) {
    accept_t *a = &accepts[i];
    if (!a->resolved && discard_possible(a->uplink, a->cycle)) account_discarded(i, a->outstanding < TABLE_ENTRIES);
  }
  memset(received, 0, sizeof received);
  memcpy(counters, chip_counter, sizeof counters);
  memset(dropped_fragments, 0, sizeof dropped_fragments);
  settle_fragments(counters, received);
  int errors = 0;
  int before = errors_total;

  /* Received regions are known exactly */
  /* A chip held in reset or hunting misses what it was sent */
  range_t exact = received[chip];
  if (loose_counters[chip]) exact.low = 0;
  errors += range_check("REGIONS_RECEIVED", chip, seen[C_REGIONS_RECEIVED], exact);

  /* Every received region ends once as kept, masked, truncated or dropped */
  int64_t lockloss_extra = seen[C_REGIONS_TRUNCATED];
  int64_t others = seen[C_REGIONS_MASKED] + seen[C_REGIONS_TRUNCATED] + seen[C_REGIONS_DROPPED];
  int64_t sum = regions_kept[chip].low + others;
  (void)lockloss_extra;
  int64_t low = seen[C_REGIONS_RECEIVED] + lockloss_trailer_regions_low[chip];
  int64_t high = seen[C_REGIONS_RECEIVED] + lockloss_trailer_regions_high[chip];
  /* After a clear in traffic the kept regions are known only as a range */
  if (regions_kept[chip].high + others < low || sum > high) {
    char text[256];
    snprintf(text, sizeof text,
             "chip %d region accounting: kept %lld + masked %lld + truncated %lld + dropped %lld = %lld, received %lld (lock-loss trailer share %lld to %lld)",
             chip, (long long)regions_kept[chip].low, (long long)seen[C_REGIONS_MASKED],
             (long long)seen[C_REGIONS_TRUNCATED], (long long)seen[C_REGIONS_DROPPED], (long long)sum,
             (long long)seen[C_REGIONS_RECEIVED], (long long)lockloss_trailer_regions_low[chip],
             (long long)lockloss_trailer_regions_high[chip]);
    model_error(text, NULL);
    errors++;
  }

  /* Every header that was not bound is counted once by its outcome */
  int64_t drops = seen[C_FRAGMENTS_LATE] + seen[C_FRAGMENTS_DUPLICATE] + seen[C_FRAGMENTS_UNMATCHED] +
                  seen[C_FRAGMENTS_DESYNC] + seen[C_FRAGMENTS_QUARANTINED];
  if (!loose_counters[chip] && (drops < dropped_fragments[chip].low || drops > dropped_fragments[chip].high)) {
    char text[200];
    snprintf(text, sizeof text, "chip %d: %lld headers counted late, duplicate, unmatched, desync or quarantined, %lld were not bound",
             chip, (long long)drops, (long long)dropped_fragments[chip].low);
    model_error(text, NULL);
    errors++;
  }

  static const int checked[] = {C_FRAGMENTS_CORRUPTED, C_CRC_ERRORS, C_REGIONS_MASKED, C_REGIONS_TRUNCATED, C_REGIONS_DROPPED,
                                C_FRAGMENTS_LATE, C_FRAGMENTS_DUPLICATE, C_FRAGMENTS_UNMATCHED,
                                C_FRAGMENTS_DESYNC, C_FRAGMENTS_QUARANTINED, C_FRAGMENTS_TRUNCATED,
                                C_FRAGMENTS_LOST, C_DATA_OUTSIDE, C_TIMEOUTS, C_QUARANTINES,
                                C_LOCK_LOSSES, C_BIT_ERRORS, C_READBACK_OVERFLOWS};
  for (unsigned k = 0; k < sizeof checked / sizeof checked[0]; k++) {
    int which = checked[k];
    range_t expected = counters[chip][which];
    /* Corrupted fragments are known from the events alone, so they are checked on every chip */
    if (loose_counters[chip] && which != C_REGIONS_MASKED && which != C_FRAGMENTS_CORRUPTED) continue;
    errors += range_check(chip_counter_names[which], chip, seen[which], expected);
  }
  (void)before;
  return errors;
}

/* COUNTER_CLEAR at idle: what came before is no longer counted */
void gm_reset_counters(void) {
  memset(chip_counter, 0, sizeof chip_counter);
  memset(regions_kept, 0, sizeof regions_kept);
  memset(lockloss_trailer_regions_low, 0, sizeof lockloss_trailer_regions_low);
  memset(lockloss_trailer_regions_high, 0, sizeof lockloss_trailer_regions_high);
  fragment_counter_start = fragment_count;
  accept_counter_start = accept_count;
  memset(events_sent, 0, sizeof events_sent);
  memset(event_words, 0, sizeof event_words);
}

/* COUNTER_CLEAR in traffic: the testbench holds the uplink and the timing
   system around the clear edge, so that only link-side counts straddle it */
void gm_counter_clear_at(long long cycle) {
  memset(chip_counter, 0, sizeof chip_counter);
  memset(regions_kept, 0, sizeof regions_kept);
  memset(lockloss_trailer_regions_low, 0, sizeof lockloss_trailer_regions_low);
  memset(lockloss_trailer_regions_high, 0, sizeof lockloss_trailer_regions_high);
  memset(events_sent, 0, sizeof events_sent);
  memset(event_words, 0, sizeof event_words);
  clear_cycle = cycle;
}

/* Extra counter expectations that the testbench knows from its stimulus */
void gm_expect_counter(int chip, int which, long long low, long long high) {
  count(chip, which, low, high);
}

void gm_expect_lockloss_trailer(int chip, long long low, long long high) {
  lockloss_trailer_regions_low[chip] += low;
  lockloss_trailer_regions_high[chip] += high;
}

void gm_loose_counters(int chip) { loose_counters[chip] = 1; }

/* Global counters, read once idle. Per uplink: events sent, words sent, events discarded, and
   the words of packets that the testbench saw other than whole events (monitoring packets and
   cut packets). Every accepted trigger is an event sent or discarded on its uplink. */
int gm_check_global_counters(int accepted, int rejected, const svOpenArrayHandle sent_handle,
                             const svOpenArrayHandle words_handle, const svOpenArrayHandle discarded_handle,
                             const svOpenArrayHandle other_words_handle) {
  int errors = 0;
  char text[240];
  int64_t sent[NUM_UPLINKS], words[NUM_UPLINKS], discarded[NUM_UPLINKS], other_words[NUM_UPLINKS];
  for (int u = 0; u < NUM_UPLINKS; u++) {
    sent[u] = *(uint32_t *)svGetArrElemPtr1(sent_handle, u);
    words[u] = *(uint32_t *)svGetArrElemPtr1(words_handle, u);
    discarded[u] = *(uint32_t *)svGetArrElemPtr1(discarded_handle, u);
    other_words[u] = *(uint32_t *)svGetArrElemPtr1(other_words_handle, u);
  }

  /* Triggers still open at the end had no event: rejected, or discarded where possible. They
     are classified here without being passed, so that a later check still sees their events. */
  int64_t taken = 0, rejected_sure = 0, total = 0;
  int64_t missed[NUM_UPLINKS] = {0}, discarded_sure[NUM_UPLINKS] = {0};
  for (int i = accept_counter_start; i < accept_count; i++) {
    accept_t *a = &accepts[i];
    if (!after_clear(a->cycle)) continue;
    total++;
    int status = a->status;
    if (!a->resolved) {
      status = discard_possible(a->uplink, a->cycle) ? ACCEPT_MISSED : ACCEPT_REJECTED;
      if (status == ACCEPT_REJECTED && a->outstanding < TABLE_ENTRIES) {
        snprintf(text, sizeof text, "L1 ID 0x%08x never reached uplink %d, but at most %d entries were open at its accept",
                 a->id, a->uplink, a->outstanding);
        model_error(text, NULL);
        errors++;
      }
    }
    if (status == ACCEPT_TAKEN) taken++;
    if (status == ACCEPT_REJECTED) rejected_sure++;
    if (status == ACCEPT_MISSED) {
      missed[a->uplink]++;
      if (a->outstanding < TABLE_ENTRIES) discarded_sure[a->uplink]++;
    }
    if (status == ACCEPT_DISCARDED) {
      missed[a->uplink]++;
      discarded_sure[a->uplink]++;
    }
  }
  int64_t discarded_all = 0;
  for (int u = 0; u < NUM_UPLINKS; u++) {
    discarded_all += discarded[u];
    if (discarded[u] < discarded_sure[u] || discarded[u] > missed[u]) {
      snprintf(text, sizeof text, "EVENTS_DISCARDED[%d] %lld, expected %lld to %lld", u, (long long)discarded[u],
               (long long)discarded_sure[u], (long long)missed[u]);
      model_error(text, NULL);
      errors++;
    }
    if (sent[u] != events_sent[u]) {
      snprintf(text, sizeof text, "EVENTS_SENT[%d] %lld, expected %lld", u, (long long)sent[u], (long long)events_sent[u]);
      model_error(text, NULL);
      errors++;
    }
    if (words[u] != ((event_words[u] + other_words[u]) & 0xFFFFFFFFLL)) {
      snprintf(text, sizeof text, "UPLINK_WORDS[%d] %lld, expected %lld", u, (long long)words[u],
               (long long)(event_words[u] + other_words[u]));
      model_error(text, NULL);
      errors++;
    }
  }
  if ((int64_t)(uint32_t)accepted != taken + discarded_all) {
    snprintf(text, sizeof text, "TRIGGERS_ACCEPTED %u, expected %lld events sent and %lld discarded",
             (uint32_t)accepted, (long long)taken, (long long)discarded_all);
    model_error(text, NULL);
    errors++;
  }
  if ((int64_t)(uint32_t)rejected != total - taken - discarded_all ||
      (int64_t)(uint32_t)rejected < rejected_sure) {
    snprintf(text, sizeof text, "TRIGGERS_REJECTED %u, expected %lld (%lld surely)", (uint32_t)rejected,
             (long long)(total - taken - discarded_all), (long long)rejected_sure);
    model_error(text, NULL);
    errors++;
  }
  return errors;
}

/* Chip health from the testbench's view of resync_req */
void gm_expect_quarantine(int chip, long long low, long long high) {
  health_t *h = &health[chip];
  if (h->count >= MAX_QUARANTINES) {
    model_error("too many quarantines to predict", NULL);
    return;
  }
  h->quarantine[h->count].low = low;
  h->quarantine[h->count].high = high;
  h->rejoin[h->count].low = h->rejoin[h->count].high = INT64_MAX;
  h->count++;
}

void gm_expect_rejoin(int chip, long long low, long long high, int offset) {
  health_t *h = &health[chip];
  if (h->count == 0) return;
  h->rejoin[h->count - 1].low = low;
  h->rejoin[h->count - 1].high = high;
  h->offset = offset;
}

int gm_chip_offset(int chip) { return health[chip].offset; }

/* Accepts among the 16 most recent up to the given one whose BCID matches */
static int rejoin_matches(int newest, uint16_t bcid) {
  int matches = 0;
  for (int i = newest; i >= 0 && i > newest - REJOIN_HISTORY; i--)
    if (accepts[i].bcid == (bcid & 0xFFF)) matches++;
  return matches;
}

/* Whether a header of a resyncing chip lets it rejoin: its BCID must match
   exactly one of the 16 most recent accepts, else the chip tries again with
   its next header */
int gm_rejoin_header(int chip, long long cycle, int bcid) {
  rejoin_check_t *r = &rejoin_check[chip];
  r->active = 1;
  r->header_cycle = cycle;
  r->bcid = (uint16_t)(bcid & 0xFFF);
  r->matches = rejoin_matches(newest_accept_at(cycle), r->bcid);
  return r->matches == 1;
}

void gm_allow_health_quarantine(int chip) {
  health_quarantine_allowed[chip] = 1;
  loose_counters[chip] = 1;
}

/* Resync pulses must follow a predicted quarantine */
int gm_resync_pulse(int chip, long long cycle) {
  health_t *h = &health[chip];
  for (int q = 0; q < h->count; q++)
    if (cycle >= h->quarantine[q].low && cycle <= h->quarantine[q].high + QUARANTINE_SETTLE) return 0;
  /* A released chip may be asked to resync when it leaves quarantine */
  for (int r = 0; r < h->release_count; r++)
    if (cycle >= h->release[r] && cycle <= h->release[r] + QUARANTINE_SETTLE) return 0;
  /* A chip that the test lets collect health errors may be quarantined by them */
  if (health_quarantine_allowed[chip]) {
    gm_expect_quarantine(chip, cycle - QUARANTINE_SETTLE, cycle);
    return 0;
  }
  char text[120];
  snprintf(text, sizeof text, "chip %d resync_req at cycle %lld with no quarantine predicted", chip, (long long)cycle);
  model_error(text, NULL);
  return 1;
}

/* The accept that a fragment header extends to, for the testbench's checks */
int gm_fragment_extended_id(int handle) {
  long long index = fragments[handle].extended_index;
  return index >= 0 ? (int)accepts[index].id : -1;
}

#ifdef __cplusplus
}
#endif
