// Dunite-MMSE transaction model

#include "dn_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dn_arith.h"

// Package constants
#define NALLOC 16
#define NCTR 25
#define NRB_LIMIT 273
#define LIST_LIMIT 512
#define VAL_CYCLES 320
#define BEAT_LANES 16
#define SC_PER_PRB 12
#define ID_VALUE 0x444E4D31u
#define VERSION_VALUE 0x00000100u
#define BUDGET_RESET 11880
#define FLOOR_RESET 16
#define OSHIFT_RESET 12
#define LEAD_RESET 2048
#define AXI_OKAY 0
#define AXI_SLVERR 2

// Register addresses
#define REG_ID 0x000
#define REG_PARAM 0x004
#define REG_VERSION 0x008
#define REG_COMMIT 0x010
#define REG_COMMIT_STATUS 0x014
#define REG_SLOT_STATUS 0x018
#define REG_ESTIMATE 0x01C
#define REG_IRQ_STATUS 0x020
#define REG_IRQ_ENABLE 0x024
#define REG_CTR_CLEAR 0x028
#define REG_ABORT 0x02C
#define REG_INTAKE_LEAD 0x030
#define REG_SH_NRB 0x040
#define REG_ACT_NRB 0x050
#define REG_CTR_BASE 0x080
#define REG_SH_DESC_BASE 0x100
#define REG_ACT_DESC_BASE 0x200

// Validation codes
#define VAL_OK 0
#define VAL_ILLEGAL_FIELD 1
#define VAL_PRB_RANGE 2
#define VAL_LAYERS_ANT 3
#define VAL_OVERLAP 4
#define VAL_OVER_BUDGET 5

// Cycle estimate constants
#define EST_BLOCK 32
#define EST_OPEN 1
#define EST_READ_DELAY 3
#define EST_INV_OPEN 3
#define EST_REFILL 7
#define EST_INV_FREE 1
#define EST_FREE_LEAD 4
#define EST_ROOM 2
#define EST_HANDOFF 3
#define EST_READY 2
#define EST_COV_OPEN 7
#define EST_QRING_WAIT 3
#define EST_QRING_FREE 2
#define EST_QRING_DEPTH 4
#define ESTIMATE_MAX 0xFFFFF

// Commit states
#define COMMIT_IDLE 0
#define COMMIT_VALIDATING 1
#define COMMIT_PENDING 2

// RE flags
#define FLAG_NEAR_SINGULAR 0x01
#define FLAG_EST_MISSING 0x02
#define FLAG_EPOCH_MISMATCH 0x04
#define FLAG_LATE 0x08
#define FLAG_UNKNOWN_SLOT 0x10
#define FLAG_ABORTED 0x20
#define FLAG_TRUNCATED 0x40
#define FLAG_COV_MISSING 0x80

// Interrupt bits
#define IRQ_COMMIT_APPLIED 0
#define IRQ_COMMIT_REJECTED 1
#define IRQ_LATE 2
#define IRQ_NEAR_SINGULAR 3
#define IRQ_EST_ERROR 4
#define IRQ_EPOCH_MISMATCH 5
#define IRQ_SHADOW_LOCKED 6
#define IRQ_UNKNOWN_SLOT 7
#define IRQ_ABORT_DONE 8
#define NIRQ 9
#define IRQ_ALL 0x1FF
#define IRQ_CONTROL_MASK 0x43

// Counters
#define CTR_RE_OUT 0
#define CTR_RE_UNCOVERED 1
#define CTR_RE_LATE 2
#define CTR_RE_EPOCH 3
#define CTR_RE_UNKNOWN 4
#define CTR_RE_MISSING 5
#define CTR_GRAN_ACCEPTED 6
#define CTR_GRAN_OLD 7
#define CTR_GRAN_ORDER 8
#define CTR_GRAN_MISSING 9
#define CTR_GRAN_EPOCH 10
#define CTR_GRAN_SINGULAR 11
#define CTR_SHADOW_LOCKED 12
#define CTR_COMMIT_APPLIED 13
#define CTR_COMMIT_REJECTED 14
#define CTR_BANK_EXPIRED 15
#define CTR_RE_EQUALIZED 16
#define CTR_RE_ABORTED 17
#define CTR_GRAN_ABORTED 18
#define CTR_ABORT_DONE 19
#define CTR_RE_TRUNCATED 20
#define CTR_COV_ACCEPTED 21
#define CTR_COV_DROPPED 22
#define CTR_COV_MISSING 23
#define CTR_RE_COV_MISSING 24

#define NEVER (1LL << 62)
#define SLOT_RING 8
#define RE_QUEUE 8192
#define LATE_EITHER 2
#define UNCOVERED_HOLD 8
#define IRQ_QUEUE 64
#define CTR_QUEUE 256

// Cycles by which a full granule store can delay the judgment of a granule's first beat beyond the
// cycle that the ports fix. Interrupt 4 may be set this late, and in builds of one beat a granule,
// a granule judged this close to a timed close of its intake may fall on either side of it.
#define JUDGE_SLACK 8


// Estimate granules between their first beat and their judgment or tlast
#define EST_QUEUE 4

// Abort timing
#define ABORT_GRACE 2
#define ABORT_DONE_EARLIEST 4
#define ABORT_DONE_IDLE 6

// Granule states within a slot's list
#define GRAN_PENDING 0
#define GRAN_ACCEPTED 1
#define GRAN_MISSING 2
#define GRAN_UNSURE 3

// Intake states
#define INTAKE_WAITING 0
#define INTAKE_OPEN 1
#define INTAKE_CLOSED 2

// Use of a slot's bank by the equalizer
#define BANK_UNUSED 0
#define BANK_MAYBE_USED 1
#define BANK_USED 2

// Counter 15 at an expiry that the REs of the slot still in the block decide as they leave
#define EXPIRY_WAITS 2

// RE kinds in the output queue
#define RE_UNKNOWN 0
#define RE_MISMATCH 1
#define RE_WAITING 2
#define RE_TRUNCATED 3

typedef struct {
  int enable;
  int layers;
  int gran;
  int prb_start;
  int prb_count;
  int irc;
  int cov_group;
  uint32_t noise_var;
  uint32_t ant_mask;
} alloc_t;

typedef struct {
  int nrb;
  int budget;
  uint32_t det_floor;
  int out_shift;
  alloc_t alloc[NALLOC];
} table_t;

// Inverse of a covariance group of a slot, from its accepted entry
typedef struct {
  dn_cov_t inverse;
  int singular;
} cov_group_t;

typedef struct {
  int used;
  long long serial;
  int slot;
  int epoch;
  table_t table;
  long long start_cycle;
  long long expire_cycle;

  // Granule list
  int gran_total;
  int gran_base[NALLOC];
  int gran_count[NALLOC];
  int gran_size[NALLOC];

  // Covariance groups at the head of the list
  int cov_total;
  int cov_base[NALLOC];
  int cov_count[NALLOC];
  int cov_size[NALLOC];

  // Intake
  int intake;
  long long open_cycle;
  long long close_cycle;
  int timed_close;
  int close_slack;
  int close_unsure;
  int stall_unsure;
  int later_unsure;
  int last_pos;
  long long timer_from;
  int timer_slack;
  long long oldest_wait_c0;
  long long oldest_wait_from;
  unsigned char state[LIST_LIMIT];
  dn_granule_t *weights[LIST_LIMIT];
  cov_group_t *cov[LIST_LIMIT];

  // Data path
  int res_waiting;
  int res_queued;
  int bank_used;
  int expiry_late;
  int expiry_pending;
  int expiry_counted;
  long long expiry_last_serial;
  long long first_accept_cycle;
  long long last_re_serial;

  // Inverter block of the first accepted granule, and the granule that closes a block
  int first_block_last;
  long long block_close_cycle;
  int block_close_unsure;

  // Abort
  int aborted;
  int abort_closed;
  long long abort_cycle;
} slot_rec_t;

typedef struct {
  int kind;
  long long slot_serial;
  int pos;
  int alloc;
  int layers;
  int tlast;
  int slot_tag;
  int sym;
  int epoch;
  long long deadline;
  long long serial;
  long long accept_cycle;
  long long buffered_at;
  int aborted;
  int truncated;
  int32_t y[2 * DN_NANT_LIMIT];
} re_t;

// Estimate granule from its first beat until it is judged and complete
typedef struct {
  int status;
  int tuser;
  long long first_cycle;
  long long last_cycle;
  long long broken_cycle;
  long long take_cycle;
  long long judge_cycle;
  long long timer_close;
  int complete;
  int framed;
  int judged;
  int verdict;
  long long slot_serial;
  int pos;
  int unsure;
  int is_cov;
  int beats;
  int32_t h[2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT];
  int32_t raw[DN_COV_WORDS];
  int32_t first_words[BEAT_LANES];
} est_gran_t;

// Expected output beat and the counts it makes
typedef struct {
  int kind;
  int tdata[8];
  int tlast;
  int tuser[5];
  int tuser_known[5];
  uint32_t counters;
  uint32_t irqs;
} outcome_t;

typedef struct {
  int valid;
  int slot;
  int epoch;
  long long serial;
} context_t;

static struct {
  int nant;
  int nlayer;
  int nrb_max;
  int eq_ant_per_cycle;
  int gram_macs;
  int filt_macs;
  int inv_ii;
  int weight_latency;

  // Registers
  table_t shadow;
  table_t active;
  uint32_t irq_status;
  long long irq_event_cycle[NIRQ];
  long long irq_clear_cycle[NIRQ];
  int irq_queued;
  int irq_queue_bit[IRQ_QUEUE];
  long long irq_queue_cycle[IRQ_QUEUE];
  long long now;
  uint32_t irq_enable;
  int intake_lead;
  uint32_t counter[NCTR];
  int ctr_queued;
  int ctr_queue_index[CTR_QUEUE];
  long long ctr_queue_shown[CTR_QUEUE];
  uint32_t ctr_queue_amount[CTR_QUEUE];
  long long ctr_clear_cycle;
  int data_unsure;
  uint32_t counter_unsure;
  uint32_t irq_unsure;
  int settled;

  // Abort
  int abort_active;
  long long abort_cycle;
  long long abort_last_serial;
  long long abort_done_first;
  long long abort_done_last;
  int last_re_uncovered;
  long long last_uncovered_cycle;
  int abort_uncovered_tail;
  int abort_grace_left;
  int abort_grace_open;
  outcome_t either_normal;
  outcome_t either_aborted;
  long long either_cycle;
  int either_open;

  // RE that may have met the expiry of its bank
  int either_expiry;
  outcome_t either_late;
  re_t either_re;

  // Commit
  int commit_state;
  long long commit_cycle;
  int commit_code;
  int commit_result;
  int commit_alloc;
  int result_alloc;
  int result_exists;
  int estimate_reached;
  long long estimate_result;
  uint32_t estimate;

  // Slot timing
  int epoch;
  int boundary_seen;
  long long boundary_cycle;
  int epoch_before;
  context_t current;
  context_t previous;
  long long boundary_serial;
  slot_rec_t *slots[SLOT_RING];

  // Estimate assembly
  int est_beats;
  est_gran_t est[EST_QUEUE];
  int est_head;
  int est_count;
  long long est_judged_last;

  // Sample assembly
  int smp_beat;
  int smp_re_index;
  int smp_tuser;
  long long smp_symbol_c0;
  int32_t smp_y[2 * DN_NANT_LIMIT];

  // Output queue
  re_t *queue;
  int queue_head;
  int queue_count;
  long long re_serial;

  int errors;
  char message[256];
} m;

// Bookkeeping

static void model_error(const char *format, ...) {
  va_list args;

  va_start(args, format);
  vsnprintf(m.message, sizeof(m.message), format, args);
  va_end(args);
  m.errors++;
}

static void count(int index, uint32_t amount) {
  uint64_t value = (uint64_t)m.counter[index] + amount;
  m.counter[index] = value > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)value;
}

// A counter event whose cycle e the interface fixes at the ports is decided ahead of the cycle
// e + 2 from which a read shows it, so it waits here. These are counters 12 to 15, the output
// counters, counter 1, counter 6 and the framing drops of counter 8. A clear of counters 12 to 15
// waits the same way with index -1.
static void count_event(int index, uint32_t amount, long long event_cycle) {
  if (m.ctr_queued == CTR_QUEUE) {
    model_error("more than %d counter events ahead of cycle %lld", CTR_QUEUE, m.now);
    return;
  }
  m.ctr_queue_index[m.ctr_queued] = index;
  m.ctr_queue_shown[m.ctr_queued] = event_cycle + 2;
  m.ctr_queue_amount[m.ctr_queued] = amount;
  m.ctr_queued++;
}

static void count_from(int index, long long event_cycle) { count_event(index, 1, event_cycle); }

// Value of a counter once every event already given to the model is shown
static uint32_t ctr_eventual(int index) {
  uint64_t value = m.counter[index];
  long long cleared = -1;

  for (int i = 0; i < m.ctr_queued; i++) {
    if (m.ctr_queue_index[i] < 0 && index >= CTR_SHADOW_LOCKED && index <= CTR_BANK_EXPIRED &&
        m.ctr_queue_shown[i] > cleared) {
      cleared = m.ctr_queue_shown[i];
      value = 0;
    }
  }
  for (int i = 0; i < m.ctr_queued; i++) {
    if (m.ctr_queue_index[i] == index && m.ctr_queue_shown[i] >= cleared) {
      value += m.ctr_queue_amount[i];
    }
  }
  return value > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)value;
}

// A clear in cycle w drops the waiting events of the counters it zeroes at once that come before w
static void ctr_drop_before(long long cycle) {
  int kept = 0;

  for (int i = 0; i < m.ctr_queued; i++) {
    int index = m.ctr_queue_index[i];
    if (index >= 0 && (index < CTR_SHADOW_LOCKED || index > CTR_BANK_EXPIRED) &&
        m.ctr_queue_shown[i] < cycle + 2) {
      continue;
    }
    m.ctr_queue_index[kept] = index;
    m.ctr_queue_shown[kept] = m.ctr_queue_shown[i];
    m.ctr_queue_amount[kept] = m.ctr_queue_amount[i];
    kept++;
  }
  m.ctr_queued = kept;
}

// Show the waiting events and clears of the cycles up to a cycle, in order. A clear in cycle w
// drops the events before w, so it goes ahead of an event shown in the same cycle.
static void ctr_advance(long long cycle) {
  for (;;) {
    int next = -1;
    for (int i = 0; i < m.ctr_queued; i++) {
      if (m.ctr_queue_shown[i] > cycle) {
        continue;
      }
      if (next < 0 || m.ctr_queue_shown[i] < m.ctr_queue_shown[next] ||
          (m.ctr_queue_shown[i] == m.ctr_queue_shown[next] && m.ctr_queue_index[i] < 0)) {
        next = i;
      }
    }
    if (next < 0) {
      return;
    }
    if (m.ctr_queue_index[next] < 0) {
      for (int index = CTR_SHADOW_LOCKED; index <= CTR_BANK_EXPIRED; index++) {
        m.counter[index] = 0;
      }
    } else {
      count(m.ctr_queue_index[next], m.ctr_queue_amount[next]);
    }
    m.ctr_queued--;
    for (int i = next; i < m.ctr_queued; i++) {
      m.ctr_queue_index[i] = m.ctr_queue_index[i + 1];
      m.ctr_queue_shown[i] = m.ctr_queue_shown[i + 1];
      m.ctr_queue_amount[i] = m.ctr_queue_amount[i + 1];
    }
  }
}

// A source sets its status bit in its event cycle, and the bit reads 1 from the cycle after. A clear
// in cycle w drops the events before w, and an event in w wins over it.
static void raise_irq(int bit, long long cycle) {
  if (cycle < m.irq_clear_cycle[bit]) {
    return;
  }
  if (cycle > m.irq_event_cycle[bit]) {
    m.irq_event_cycle[bit] = cycle;
  }
  if (cycle < m.now) {
    m.irq_status |= 1u << bit;
    return;
  }
  if (m.irq_queued == IRQ_QUEUE) {
    model_error("more than %d interrupt events ahead of cycle %lld", IRQ_QUEUE, m.now);
    return;
  }
  m.irq_queue_bit[m.irq_queued] = bit;
  m.irq_queue_cycle[m.irq_queued] = cycle;
  m.irq_queued++;
}

// Interrupt 4 follows the judgment of a granule, which is not fixed at the ports. cycle is its
// earliest event cycle, and a clear up to JUDGE_SLACK cycles later leaves the bit undecided.
static void raise_est_error(long long cycle) {
  long long clear = m.irq_clear_cycle[IRQ_EST_ERROR];

  if (clear > cycle && clear <= cycle + JUDGE_SLACK) {
    m.irq_unsure |= 1u << IRQ_EST_ERROR;
  }
  raise_irq(IRQ_EST_ERROR, cycle);
}

// Show the events of the cycles before a cycle
static void irq_advance(long long cycle) {
  int kept = 0;

  if (cycle > m.now) {
    m.now = cycle;
  }
  for (int i = 0; i < m.irq_queued; i++) {
    if (m.irq_queue_cycle[i] < m.now) {
      m.irq_status |= 1u << m.irq_queue_bit[i];
    } else {
      m.irq_queue_bit[kept] = m.irq_queue_bit[i];
      m.irq_queue_cycle[kept] = m.irq_queue_cycle[i];
      kept++;
    }
  }
  m.irq_queued = kept;
}

// Status once every event already reported is shown
static uint32_t irq_eventual(void) {
  uint32_t status = m.irq_status;

  for (int i = 0; i < m.irq_queued; i++) {
    status |= 1u << m.irq_queue_bit[i];
  }
  return status;
}

static int popcount32(uint32_t v) {
  int n = 0;
  while (v) {
    n += v & 1;
    v >>= 1;
  }
  return n;
}

static uint32_t enabled_antennas(uint32_t mask) {
  return m.nant >= 32 ? mask : mask & ((1u << m.nant) - 1);
}

static void table_reset(table_t *t) {
  memset(t, 0, sizeof(*t));
  t->nrb = m.nrb_max;
  t->budget = BUDGET_RESET;
  t->det_floor = FLOOR_RESET;
  t->out_shift = OSHIFT_RESET;
}

static slot_rec_t *slot_by_serial(long long serial) {
  slot_rec_t *rec;

  if (serial < 0) {
    return NULL;
  }
  rec = m.slots[serial % SLOT_RING];
  return rec && rec->used && rec->serial == serial ? rec : NULL;
}

static void slot_free(slot_rec_t *rec) {
  for (int i = 0; i < LIST_LIMIT; i++) {
    free(rec->weights[i]);
    rec->weights[i] = NULL;
    free(rec->cov[i]);
    rec->cov[i] = NULL;
  }
  rec->used = 0;
}

// Descriptor words

static uint32_t desc_word(const alloc_t *a, int word) {
  switch (word) {
    case 0:
      return (uint32_t)a->enable | (uint32_t)a->layers << 4 | (uint32_t)a->gran << 8 |
             (uint32_t)a->irc << 10 | (uint32_t)a->cov_group << 12 | (uint32_t)a->prb_start << 16;
    case 1:
      return (uint32_t)a->prb_count;
    case 2:
      return a->noise_var;
    default:
      return a->ant_mask;
  }
}

static void desc_write(alloc_t *a, int word, uint32_t value) {
  switch (word) {
    case 0:
      a->enable = value & 1;
      a->layers = (value >> 4) & 0xF;
      a->gran = (value >> 8) & 0x3;
      a->irc = (value >> 10) & 1;
      a->cov_group = (value >> 12) & 0x3;
      a->prb_start = (value >> 16) & 0x1FF;
      break;
    case 1:
      a->prb_count = value & 0x1FF;
      break;
    case 2:
      a->noise_var = value;
      break;
    default:
      a->ant_mask = value;
      break;
  }
}

static uint32_t global_word(const table_t *t, int index) {
  switch (index) {
    case 0:
      return (uint32_t)t->nrb;
    case 1:
      return (uint32_t)t->budget;
    case 2:
      return t->det_floor;
    default:
      return (uint32_t)t->out_shift;
  }
}

static void global_write(table_t *t, int index, uint32_t value) {
  switch (index) {
    case 0:
      t->nrb = value & 0x1FF;
      break;
    case 1:
      t->budget = value & 0xFFFF;
      break;
    case 2:
      t->det_floor = value & 0xFFFFFF;
      break;
    default:
      t->out_shift = value & 0x1F;
      break;
  }
}

// Commit validation

static int gran_prbs(int code) { return 1 << code; }

static int psize_of(int layers) { return layers <= 2 ? 2 : layers <= 4 ? 4 : 8; }

static long long max2(long long a, long long b) { return a > b ? a : b; }
static long long earliest(long long a, long long b) { return a < b ? a : b; }

static int min2(int a, int b) { return a < b ? a : b; }

// Inverter step latency: two fetch cycles, then two INV2, four MUL2 and two ADD2 units. From
// INV_II = 64 each unit runs on a single multiplier or lane with its own latency.
static int inv_alpha(int inv_ii) {
  int inv2 = 19 + min2(inv_ii, 3) + min2(inv_ii, 4) - 2;
  int mul2 = 9 + min2(inv_ii, 8) - 1;
  int add2 = 9 + min2(inv_ii, 8) - 1;
  if (inv_ii >= 64) {
    inv2 = 49;
    mul2 = 78;
    add2 = 40;
  }
  return inv_ii < 1 ? -1 : 2 + 2 * inv2 + 4 * mul2 + 2 * add2;
}

static long long max3(long long a, long long b, long long c) { return max2(max2(a, b), c); }

static long long sat20(long long v) { return v > ESTIMATE_MAX ? ESTIMATE_MAX : v; }

// Largest divisor of n that is at most limit
static int divisor_upto(int n, int limit) {
  int best = 1;
  for (int d = 1; d <= n; d++) {
    if (n % d == 0 && d <= limit) {
      best = d;
    }
  }
  return best;
}

// Filter shape of the build
typedef struct {
  int ng;
  int np;
  int parts;
  int narrow;
} est_filter_t;

static est_filter_t est_filter(void) {
  est_filter_t s;
  int ga = m.filt_macs / (m.nlayer * m.nlayer);
  int rows = m.nlayer;
  int terms = m.nlayer;

  if (16 / m.nlayer < ga) {
    ga = 16 / m.nlayer;
  }
  if (m.eq_ant_per_cycle < ga) {
    ga = m.eq_ant_per_cycle;
  }
  if (ga < 1 || ga > m.nant) {
    ga = 1;
  }
  s.narrow = m.filt_macs < m.nlayer * m.nlayer;
  if (s.narrow) {
    rows = m.filt_macs >= m.nlayer ? divisor_upto(m.nlayer, m.filt_macs / m.nlayer) : 1;
    terms = m.filt_macs >= m.nlayer ? m.nlayer : divisor_upto(m.nlayer, m.filt_macs);
  }
  s.ng = m.nant / ga;
  s.parts = m.nlayer / rows;
  s.np = s.ng * s.parts * (m.nlayer / terms);
  return s;
}

static int est_load(int layers) {
  int half = (layers + 1) / 2;
  return half <= 1 ? 6 : half * (half + 1) + 5;
}

// Cycles between layers in a narrow gain stage
#define FILT_GAIN_GAP 22

static int est_latency(est_filter_t s, int layers) {
  int ld = est_load(layers);
  if (s.narrow) {
    return s.np + 2 * m.nant * s.parts + FILT_GAIN_GAP * m.nlayer + 34 + ld;
  }
  return 3 * s.ng + m.nlayer + 38 + ld;
}

// Narrow builds keep two granules in flight
static int est_entries(est_filter_t s) {
  if (s.narrow) {
    return 2;
  }
  return s.np < 8 ? 16 : 8;
}

// Per-granule costs of the cycle estimate for a layer count
typedef struct {
  long long q;
  long long kg;
  long long f;
  long long lf;
  long long h;
} est_cost_t;

static est_cost_t est_cost(int layers, int longest, int lg) {
  est_cost_t c;
  est_filter_t s = est_filter();
  int p = psize_of(layers);
  int bt = m.nant * m.nlayer / BEAT_LANES;
  int reads = m.nant / m.gram_macs * layers * (layers + 1) / 2;
  int lf = est_latency(s, layers);
  int ne = est_entries(s);

  c.q = max3(bt, reads, p * (p + 1) / 2);
  c.h = EST_OPEN + EST_READ_DELAY - 2 + min2(bt, reads);
  c.kg = c.h + 14 + lg + p * (p + 1) / 2 + EST_INV_OPEN;
  c.f = max2(max3(s.np + 1, est_load(layers), (est_latency(s, longest) + ne) / ne), m.inv_ii);
  if (s.narrow && FILT_GAIN_GAP * m.nlayer + 1 > c.f) {
    c.f = FILT_GAIN_GAP * m.nlayer + 1;
  }
  c.lf = lf;
  return c;
}

// Front term of a block from start to end that reuses the input ring slots of the block
// from k_start, whose first slot is released at z. The first waiting granule commits
// p (p + 1) / 2 + EST_REFILL after the release of its slot, and the rest follow at the larger
// of q and the release interval.
static long long ring_front(long long z, int k_start, int start, int end, est_cost_t last, int lg) {
  int first = max2(start, k_start + 64);
  long long y = last.h + lg + 14 - EST_REFILL;
  long long step = max2(last.q, m.inv_ii);
  return z + (long long)(first - 64 - k_start) * m.inv_ii + (end - first - 1) * step - y;
}

// Timings of the covariance inverter and the whitening unit, from the package functions of
// the build
static struct {
  int set;
  int cinv_latency;
  int cinv_follow;
  int cinv_interval;
  int cinv_contexts;
  int wht_latency;
  int wht_interval;
} est_irc;

void dn_m_set_irc_timing(int cinv_latency, int cinv_follow, int cinv_interval, int cinv_contexts,
                         int wht_latency, int wht_interval) {
  est_irc.set = 1;
  est_irc.cinv_latency = cinv_latency;
  est_irc.cinv_follow = cinv_follow;
  est_irc.cinv_interval = cinv_interval;
  est_irc.cinv_contexts = cinv_contexts;
  est_irc.wht_latency = wht_latency;
  est_irc.wht_interval = wht_interval;
}

// Cycle estimate of the weight path. *over_alloc is the allocation of the last granule of the
// first block whose running estimate is above the budget, or -1.
static long long estimate_cycles(const table_t *t, int *over_alloc) {
  int list_layers[LIST_LIMIT];
  int list_alloc[LIST_LIMIT];
  int list_group[LIST_LIMIT];
  long long cov_start[LIST_LIMIT];
  long long cov_ready[LIST_LIMIT];
  long long cov_front[LIST_LIMIT];
  int groups = 0;
  int bc = 1 + (m.nant * (m.nant + 1) / 2 + BEAT_LANES - 1) / BEAT_LANES;
  int count = 0;
  int alpha = inv_alpha(m.inv_ii);
  int lg = 0;

  // Per-block history, indexed by block
  int b_start[LIST_LIMIT];
  int b_end[LIST_LIMIT];
  int b_last_layers[LIST_LIMIT];
  long long b_z[LIST_LIMIT];
  long long b_d[LIST_LIMIT];
  int blocks = 0;
  long long a_prev = 0;
  long long g_prev = 0;
  long long v_prev = 0;
  long long f_prev = 0;
  long long e = 0;
  int layers_max = 0;

  *over_alloc = -1;
  if (m.filt_macs < 1 || m.gram_macs < 1 || alpha < 0) {
    model_error("the cycle estimate needs the build parameters from dn_m_set_build");
    return 0;
  }
  while ((1 << lg) < m.gram_macs) {
    lg++;
  }

  // Granule list, with the slot covariance group of each IRC granule or -1
  for (int a = 0; a < NALLOC; a++) {
    const alloc_t *d = &t->alloc[a];
    int granules = d->enable ? (d->prb_count + gran_prbs(d->gran) - 1) / gran_prbs(d->gran) : 0;
    int size = 4 << d->cov_group;
    int base = groups;
    if (d->enable && d->irc) {
      groups += (d->prb_count + size - 1) / size;
    }
    for (int g = 0; g < granules && count < LIST_LIMIT; g++) {
      list_layers[count] = d->layers;
      list_alloc[count] = a;
      list_group[count] = d->irc ? base + g * gran_prbs(d->gran) / size : -1;
      count++;
    }
  }
  if (groups > 0 && !est_irc.set) {
    model_error("the cycle estimate of an IRC table needs the timings from dn_m_set_irc_timing");
    return 0;
  }

  // The granules follow the covariance entries of the slot
  a_prev = (long long)groups * bc;

  // Blocks of up to 32 granules of one P, through the recurrence
  for (int start = 0; start < count; blocks++) {
    int p = psize_of(list_layers[start]);
    int steps = p == 8 ? 10 : 1;
    int n = 0;
    int end;
    int j;
    long long s_sum = 0;
    long long w, u, a_now, r, g_now, t_now, v_now, d_now, f_now;
    est_cost_t last;

    // Front of each granule: IRC granules whiten no faster than wht_interval, the first granule
    // of a covariance group waits for its inverse, and a granule behind an IRC one waits out the
    // whitening latency
    a_now = a_prev;
    while (start + n < count && n < EST_BLOCK && psize_of(list_layers[start + n]) == p) {
      est_cost_t c;
      int x = start + n;
      int group = list_group[x];
      layers_max = list_layers[x] > layers_max ? list_layers[x] : layers_max;
      c = est_cost(list_layers[x], layers_max, lg);
      if (group >= 0) {
        c.q = max2(c.q, est_irc.wht_interval);
      } else if (x > 0 && list_group[x - 1] >= 0) {
        a_now += est_irc.wht_latency;
      }
      if (group >= 0 && (x == 0 || list_group[x - 1] != group)) {
        long long ce = EST_OPEN + (long long)(group + 1) * bc - 1;
        long long cs = ce + EST_COV_OPEN;
        if (group > 0) {
          cs = max2(cs, cov_start[group - 1] + est_irc.cinv_interval);
        }
        if (group >= est_irc.cinv_contexts) {
          cs = max2(cs, cov_ready[group - est_irc.cinv_contexts]);
        }
        if (group >= EST_QRING_DEPTH) {
          cs = max2(cs, cov_front[group - EST_QRING_DEPTH] + est_irc.wht_latency + EST_QRING_FREE);
        }
        cs = sat20(cs);
        cov_start[group] = cs;
        // A group alone in the core takes the idle latency
        if (group == groups - 1 && (group == 0 || cs >= cov_ready[group - 1])) {
          cov_ready[group] = sat20(cs + est_irc.cinv_latency);
        } else {
          cov_ready[group] = sat20(cs + est_irc.cinv_follow);
        }
        a_now = max2(a_now, cov_ready[group] + EST_QRING_WAIT);
      }
      a_now += c.q;
      if (c.q == m.nant * m.nlayer / BEAT_LANES && (n == 0 || list_alloc[x] != list_alloc[x - 1])) {
        a_now++;
      }
      if (group >= 0) {
        cov_front[group] = sat20(a_now);
      }
      s_sum += c.f;
      n++;
    }
    end = start + n;
    last = est_cost(list_layers[end - 1], layers_max, lg);
    if (list_group[end - 1] >= 0) {
      last.q = max2(last.q, est_irc.wht_interval);
      last.kg += est_irc.wht_latency;
      last.h += est_irc.wht_latency;
    }
    w = ((long long)n * m.inv_ii + alpha) * (steps - 1) + alpha;
    u = (long long)steps * ((long long)n * m.inv_ii + alpha) - alpha + 1;

    // Ring terms against every earlier block whose input ring slots this block reuses, up to
    // the block d that holds list position j
    j = end - 65;
    r = 0;
    if (j >= 0) {
      int d = 0;
      for (d = 0; b_start[d] > j || j >= b_end[d]; d++) {
        if (b_end[d] + 64 > start) {
          a_now = max2(a_now, ring_front(b_z[d], b_start[d], start, end, last, lg));
        }
      }
      a_now = max2(a_now, ring_front(b_z[d], b_start[d], start, end, last, lg));
      r = b_d[d] + (long long)(j - b_start[d]) * est_cost(b_last_layers[d], b_last_layers[d], lg).f +
          est_load(psize_of(b_last_layers[d])) - EST_FREE_LEAD + EST_ROOM;
    }
    a_now = sat20(a_now);
    r = sat20(r);
    g_now = sat20(max2(a_now + last.kg, g_prev + (long long)n * p * (p + 1) / 2));
    t_now = sat20(max3(v_prev, g_now, r));
    v_now = sat20(t_now + u);
    d_now = sat20(max2(f_prev, t_now + w + m.inv_ii - 1 + EST_HANDOFF));
    f_now = sat20(d_now + s_sum);
    e = sat20(f_now + est_cost(layers_max, layers_max, lg).lf + EST_READY - last.f);
    if (e > t->budget && *over_alloc < 0) {
      *over_alloc = list_alloc[end - 1];
    }

    // Keep the block for later ring terms
    b_start[blocks] = start;
    b_end[blocks] = end;
    b_last_layers[blocks] = list_layers[end - 1];
    b_z[blocks] = sat20(t_now + w + m.inv_ii - 1 + EST_INV_FREE);
    b_d[blocks] = d_now;
    a_prev = a_now;
    g_prev = g_now;
    v_prev = v_now;
    f_prev = f_now;
    start = end;
  }
  return e;
}

static void validate(const table_t *t, int *code, int *alloc_index) {
  int over_alloc;

  *code = VAL_OK;
  *alloc_index = 0;
  m.estimate_reached = 0;

  // Global fields
  if (t->nrb == 0 || t->nrb > m.nrb_max || t->budget == 0 || t->det_floor == 0 ||
      t->det_floor >= (1u << 23)) {
    *code = VAL_ILLEGAL_FIELD;
    return;
  }

  // Allocations in index order
  for (int a = 0; a < NALLOC; a++) {
    const alloc_t *d = &t->alloc[a];
    if (!d->enable) {
      continue;
    }
    *alloc_index = a;
    if (d->layers == 0 || d->layers > m.nlayer || d->gran == 3 || d->prb_count == 0) {
      *code = VAL_ILLEGAL_FIELD;
      return;
    }
    if (d->prb_start + d->prb_count > t->nrb) {
      *code = VAL_PRB_RANGE;
      return;
    }
    if (d->layers > popcount32(enabled_antennas(d->ant_mask))) {
      *code = VAL_LAYERS_ANT;
      return;
    }
    for (int b = 0; b < a; b++) {
      const alloc_t *o = &t->alloc[b];
      if (o->enable && d->prb_start < o->prb_start + o->prb_count &&
          o->prb_start < d->prb_start + d->prb_count) {
        *code = VAL_OVERLAP;
        return;
      }
    }
  }
  *alloc_index = 0;

  // Cycle estimate against the budget
  m.estimate_reached = 1;
  m.estimate_result = estimate_cycles(t, &over_alloc);
  if (over_alloc >= 0) {
    *code = VAL_OVER_BUDGET;
    *alloc_index = over_alloc;
  }
}

// Commit state at a cycle, after the validation result has landed
static void commit_advance(long long cycle) {
  if (m.commit_state != COMMIT_VALIDATING || cycle < m.commit_cycle + VAL_CYCLES) {
    return;
  }
  m.result_exists = 1;
  m.commit_code = m.commit_result;
  if (m.estimate_reached) {
    m.estimate = (uint32_t)m.estimate_result;
  }
  if (m.commit_result == VAL_OK) {
    m.commit_state = COMMIT_PENDING;
    return;
  }
  m.commit_state = COMMIT_IDLE;
  m.commit_alloc = m.result_alloc;
  count_from(CTR_COMMIT_REJECTED, m.commit_cycle + VAL_CYCLES);
  raise_irq(IRQ_COMMIT_REJECTED, m.commit_cycle + VAL_CYCLES);
}

// The shadow copy is locked from the commit write through the boundary cycle that applies it.
// A rejection unlocks it in cycle t + V, where the result lands.
static int shadow_locked(void) {
  return m.commit_state == COMMIT_VALIDATING || m.commit_state == COMMIT_PENDING;
}

// Slot records and intake

static void build_list(slot_rec_t *rec) {
  int position = 0;

  // Covariance groups of the IRC allocations
  for (int a = 0; a < NALLOC; a++) {
    const alloc_t *d = &rec->table.alloc[a];
    rec->cov_base[a] = position;
    rec->cov_size[a] = 4 << d->cov_group;
    rec->cov_count[a] = 0;
    if (d->enable && d->irc) {
      rec->cov_count[a] = (d->prb_count + rec->cov_size[a] - 1) / rec->cov_size[a];
      position += rec->cov_count[a];
    }
  }
  rec->cov_total = position;

  // Granules
  for (int a = 0; a < NALLOC; a++) {
    const alloc_t *d = &rec->table.alloc[a];
    rec->gran_base[a] = position;
    rec->gran_count[a] = 0;
    rec->gran_size[a] = gran_prbs(d->gran);
    if (!d->enable) {
      continue;
    }
    rec->gran_count[a] = (d->prb_count + rec->gran_size[a] - 1) / rec->gran_size[a];
    position += rec->gran_count[a];
  }
  rec->gran_total = position < LIST_LIMIT ? position : LIST_LIMIT;
}

static void intake_open(slot_rec_t *rec, long long cycle);

// Layer count of a channel granule position
static int position_layers(const slot_rec_t *rec, int pos) {
  for (int a = 0; a < NALLOC; a++) {
    if (pos >= rec->gran_base[a] && pos < rec->gran_base[a] + rec->gran_count[a]) {
      return rec->table.alloc[a].layers;
    }
  }
  return 0;
}

// Last list position of the inverter block that holds a channel granule position. Runs of one
// padded size are cut into blocks of EST_BLOCK from their start, as in the cycle estimate.
static int block_last(const slot_rec_t *rec, int pos) {
  int start = rec->cov_total;

  while (start < rec->gran_total) {
    int p = psize_of(position_layers(rec, start));
    int end = start;
    while (end + 1 < rec->gran_total && end + 1 - start < EST_BLOCK &&
           psize_of(position_layers(rec, end + 1)) == p) {
      end++;
    }
    if (pos <= end) {
      return end;
    }
    start = end + 1;
  }
  return pos;
}

// Mark list positions missing in one step, covariance groups on counter 23 and granules on 9
static void mark_missing(slot_rec_t *rec, int from, int to, long long event) {
  int groups = 0;
  int granules = 0;

  for (int pos = from; pos < to; pos++) {
    rec->state[pos] = GRAN_MISSING;
    if (pos < rec->cov_total) {
      groups++;
    } else {
      granules++;
    }
  }
  if (groups) {
    count(CTR_COV_MISSING, (uint32_t)groups);
  }
  if (granules) {
    count(CTR_GRAN_MISSING, (uint32_t)granules);
  }
  if (groups || granules) {
    raise_est_error(event);
  }
}

static void intake_close(slot_rec_t *rec, long long cycle) {
  slot_rec_t *next;

  if (rec->intake != INTAKE_OPEN) {
    return;
  }

  // An abort closes the intake without marking granules missing
  if (!rec->aborted) {
    mark_missing(rec, rec->last_pos + 1, rec->gran_total, cycle + 1);
  }
  rec->intake = INTAKE_CLOSED;
  rec->close_cycle = cycle;

  next = slot_by_serial(rec->serial + 1);
  if (next && next->intake == INTAKE_WAITING) {
    intake_open(next, cycle);
  }
}

// Whether an intake may open in a cycle, which is never the cycle after a boundary or an abort
// request. Only the latest of each is held, and later ones move an opening already taken.
static int open_allowed(long long open) {
  return !(m.boundary_seen && open == m.boundary_cycle + 1) &&
         !(m.abort_cycle >= 0 && open == m.abort_cycle + 1);
}

// Open an intake in the cycle after a close record, or in the second cycle after a boundary. The
// record holds the cycle two before the opening.
static void intake_open(slot_rec_t *rec, long long cycle) {
  long long open = cycle + 2;

  while (!open_allowed(open)) {
    open++;
  }
  rec->intake = INTAKE_OPEN;
  rec->open_cycle = open - 2;
}

// Move an opening that falls in the cycle after a boundary or an abort request made in a given
// cycle. The close that gave it was taken first, so no judgment has used the intake yet.
static void intake_defer(long long event) {
  for (int i = 0; i < SLOT_RING; i++) {
    slot_rec_t *rec = m.slots[i];
    if (rec && rec->used && rec->intake == INTAKE_OPEN && rec->open_cycle + 2 == event + 1) {
      rec->open_cycle++;
    }
  }
}

static slot_rec_t *open_intake(void) {
  for (long long serial = m.boundary_serial - 2; serial <= m.boundary_serial; serial++) {
    slot_rec_t *rec = slot_by_serial(serial);
    if (rec && rec->intake == INTAKE_OPEN) {
      return rec;
    }
  }
  return NULL;
}

// Next timed close x of the open intake, given as x - 1, the first cycle in which a granule that
// ends there is dropped. A close record holds x - 1 the same way, and an intake record holds the
// cycle two before it opens, so that the next intake opens two cycles after the close record, or
// later where that cycle follows a boundary or an abort request.
static long long intake_deadline(const slot_rec_t *rec, int *by_timer) {
  long long deadline = NEVER;

  *by_timer = 0;

  // Close a slot with no enabled allocation in the cycle after it opens
  if (rec->gran_total == 0) {
    return rec->open_cycle + 2;
  }
  if (rec->timer_from >= 0) {
    deadline = rec->timer_from + rec->table.budget;
    *by_timer = 1;
  }

  // Lead close, never before the cycle after c + 2, and ahead of the timer in a tie
  if (rec->oldest_wait_c0 >= 0) {
    long long lead = max2(rec->oldest_wait_c0 + rec->table.budget - m.intake_lead,
                          rec->oldest_wait_from + 2);
    if (lead <= deadline) {
      deadline = lead;
      *by_timer = 0;
    }
  }

  // A close due before the intake opens comes in the cycle after it opens
  return deadline != NEVER && deadline < rec->open_cycle + 2 ? rec->open_cycle + 2 : deadline;
}

static void abort_advance(long long cycle);
static long long judge_cycle(const est_gran_t *g);
static void judge(est_gran_t *g, long long cycle);
static int est_retire(long long before);
static void est_rekind(long long cycle);

static est_gran_t *est_unjudged(void) {
  for (int i = 0; i < m.est_count; i++) {
    est_gran_t *g = &m.est[(m.est_head + i) % EST_QUEUE];
    if (!g->judged) {
      return g;
    }
  }
  return NULL;
}

// Take the judgments of first beats, the ends of granules and the timed closes up to a cycle in
// their order. A judgment can restart the timer, and a close can leave a later judgment or a
// granule still in progress to the closed intake.
static void advance(long long cycle) {
  est_retire(cycle);
  irq_advance(cycle);
  commit_advance(cycle);
  ctr_advance(cycle);
  abort_advance(cycle);
  for (;;) {
    slot_rec_t *rec = open_intake();
    est_gran_t *g = est_unjudged();
    long long close_at = NEVER;
    long long judge_at = NEVER;
    int by_timer = 0;

    if (rec) {
      close_at = intake_deadline(rec, &by_timer);
    }
    if (g) {
      judge_at = judge_cycle(g);
    }
    if (est_retire(earliest(earliest(judge_at, close_at), cycle))) {
      continue;
    }
    if (judge_at <= cycle && judge_at <= close_at) {
      judge(g, judge_at);
      continue;
    }
    if (close_at > cycle) {
      break;
    }
    intake_close(rec, close_at);
    rec->timed_close = 1;
    rec->close_slack = by_timer && rec->timer_slack;
  }
}

// Datapath abort

// Whether an abort is in progress in a cycle after its write: 1 yes, 0 no, -1 not decided
static int abort_state(long long cycle) {
  if (!m.abort_active) {
    return 0;
  }
  if (m.abort_done_first < 0 || cycle < m.abort_done_first) {
    return 1;
  }
  return cycle >= m.abort_done_last ? 0 : -1;
}

// The event is the last cycle in which ABORT reads 1. Where the interface leaves the completion
// open, the bit is set at once and a clear inside the window leaves it undecided.
static void abort_finish(void) {
  m.abort_active = 0;
  count(CTR_ABORT_DONE, 1);
  if (m.abort_done_first == m.abort_done_last) {
    raise_irq(IRQ_ABORT_DONE, m.abort_done_first - 1);
    return;
  }
  m.irq_status |= 1u << IRQ_ABORT_DONE;
  m.irq_event_cycle[IRQ_ABORT_DONE] = m.abort_done_last - 1;
}

// Set the completion window once the last RE that holds the abort has left
static void abort_hold_done(long long cycle, int uncovered_after) {
  long long first = cycle + 2;
  long long last;

  if (first < m.abort_cycle + ABORT_DONE_EARLIEST) {
    first = m.abort_cycle + ABORT_DONE_EARLIEST;
  }
  last = first;
  if (uncovered_after && last < m.abort_cycle + ABORT_DONE_IDLE) {
    last = m.abort_cycle + ABORT_DONE_IDLE;
  }
  m.abort_done_first = first;
  m.abort_done_last = last;
}

static void abort_advance(long long cycle) {
  // Close the intakes of the aborted slots in the cycle after the abort
  for (long long serial = m.boundary_serial - 2; serial <= m.boundary_serial; serial++) {
    slot_rec_t *rec = slot_by_serial(serial);
    if (rec && rec->aborted && !rec->abort_closed && cycle > rec->abort_cycle) {
      rec->abort_closed = 1;
      intake_close(rec, rec->abort_cycle);
    }
  }
  if (m.abort_active && m.abort_done_first >= 0 && cycle >= m.abort_done_last) {
    abort_finish();
  }
}

static void abort_start(long long cycle) {
  context_t *contexts[2] = {&m.previous, &m.current};

  m.abort_active = 1;
  m.abort_cycle = cycle;
  m.abort_grace_left = ABORT_GRACE;
  m.abort_grace_open = 1;
  intake_defer(cycle);

  // Mark the slots begun before the abort, oldest first, because a waiting intake opens when the
  // one before it closes
  for (int i = 0; i < 2; i++) {
    slot_rec_t *rec = contexts[i]->valid ? slot_by_serial(contexts[i]->serial) : NULL;
    // Keep the first abort of a slot, because it decided the granules that came after it
    if (rec && rec->start_cycle < cycle && !rec->aborted) {
      rec->aborted = 1;
      rec->abort_closed = 0;
      rec->abort_cycle = cycle;
    }
  }

  // Every RE in the block that matched a slot context is aborted, and the last one holds the abort
  m.abort_last_serial = -1;
  m.abort_done_first = -1;
  m.abort_uncovered_tail = m.last_re_uncovered;
  for (int i = 0; i < m.queue_count; i++) {
    re_t *re = &m.queue[(m.queue_head + i) % RE_QUEUE];
    if (re->kind != RE_UNKNOWN) {
      re->aborted = 1;
    }
    m.abort_last_serial = re->serial;
  }
  if (m.queue_count == 0) {
    abort_hold_done(cycle - 2, 1);
  }
}

// Aborted slot still held as a context
static slot_rec_t *aborted_context(int slot_tag) {
  context_t *contexts[2] = {&m.current, &m.previous};

  for (int i = 0; i < 2; i++) {
    slot_rec_t *rec = contexts[i]->valid ? slot_by_serial(contexts[i]->serial) : NULL;
    if (rec && rec->aborted && rec->slot == slot_tag) {
      return rec;
    }
  }
  return NULL;
}

void dn_m_abort_done(long long cycle) {
  advance(cycle);
  if (!m.abort_active) {
    return;
  }
  if (abort_state(cycle) > 0) {
    model_error("abort reported complete in cycle %lld, before its REs have left", cycle);
    return;
  }
  abort_finish();
}

// Register port

int dn_m_axil_write(long long cycle, int addr, int data, int strb) {
  uint32_t value = (uint32_t)data;
  uint32_t bytes = 0;
  int shadow_global = addr >= REG_SH_NRB && addr < REG_ACT_NRB;
  int shadow_desc = addr >= REG_SH_DESC_BASE && addr < REG_SH_DESC_BASE + 16 * NALLOC;

  advance(cycle);
  for (int i = 0; i < 4; i++) {
    if ((strb >> i) & 1) {
      bytes |= 0xFFu << (8 * i);
    }
  }
  if (addr & 3) {
    return AXI_SLVERR;
  }

  // Shadow copy
  if (shadow_global || shadow_desc) {
    if (shadow_locked()) {
      count_from(CTR_SHADOW_LOCKED, cycle + 1);
      raise_irq(IRQ_SHADOW_LOCKED, cycle + 1);
      return AXI_SLVERR;
    }
    if (shadow_global) {
      int index = (addr - REG_SH_NRB) / 4;
      uint32_t old = global_word(&m.shadow, index);
      global_write(&m.shadow, index, (old & ~bytes) | (value & bytes));
    } else {
      int offset = addr - REG_SH_DESC_BASE;
      alloc_t *a = &m.shadow.alloc[offset / 16];
      uint32_t old = desc_word(a, (offset % 16) / 4);
      desc_write(a, (offset % 16) / 4, (old & ~bytes) | (value & bytes));
    }
    return AXI_OKAY;
  }

  switch (addr) {
    case REG_COMMIT:
      if (m.commit_state != COMMIT_IDLE) {
        return AXI_SLVERR;
      }
      if (value & bytes & 1) {
        m.commit_state = COMMIT_VALIDATING;
        m.commit_cycle = cycle;
        validate(&m.shadow, &m.commit_result, &m.result_alloc);
      }
      return AXI_OKAY;
    case REG_IRQ_STATUS:
      for (int bit = 0; bit < NIRQ; bit++) {
        if (((value & bytes) >> bit) & 1) {
          m.irq_status &= ~(1u << bit);
          m.irq_clear_cycle[bit] = cycle;
          m.irq_unsure &= ~(1u << bit);
        }
      }

      // An interrupt 4 event up to JUDGE_SLACK cycles before the clear may still come after it
      if ((value & bytes) >> IRQ_EST_ERROR & 1 && m.irq_event_cycle[IRQ_EST_ERROR] < cycle &&
          m.irq_event_cycle[IRQ_EST_ERROR] + JUDGE_SLACK >= cycle) {
        m.irq_unsure |= 1u << IRQ_EST_ERROR;
      }

      // A completion that reads 1 in the cycle after the clear would keep the bit
      if ((value & bytes) >> IRQ_ABORT_DONE & 1 && m.abort_active && m.abort_done_first >= 0 &&
          m.abort_done_first != m.abort_done_last && cycle + 1 >= m.abort_done_first &&
          cycle + 1 <= m.abort_done_last) {
        m.irq_unsure |= 1u << IRQ_ABORT_DONE;
      }
      return AXI_OKAY;
    case REG_IRQ_ENABLE:
      m.irq_enable = ((m.irq_enable & ~bytes) | (value & bytes)) & IRQ_ALL;
      return AXI_OKAY;
    case REG_CTR_CLEAR:
      if (value & bytes & 1) {
        uint32_t held[CTR_BANK_EXPIRED - CTR_SHADOW_LOCKED + 1];
        memcpy(held, &m.counter[CTR_SHADOW_LOCKED], sizeof(held));
        memset(m.counter, 0, sizeof(m.counter));
        memcpy(&m.counter[CTR_SHADOW_LOCKED], held, sizeof(held));
        ctr_drop_before(cycle);
        count_from(-1, cycle);
        m.ctr_clear_cycle = cycle;
        m.data_unsure = m.queue_count > 0;
        m.counter_unsure = 0;
      }
      return AXI_OKAY;
    case REG_ABORT: {
      int state = abort_state(cycle);
      if (state < 0) {
        model_error("ABORT written in cycle %lld while the previous abort may still run", cycle);
        return AXI_OKAY;
      }
      if (state > 0) {
        return AXI_SLVERR;
      }
      if (value & bytes & 1) {
        abort_start(cycle);
      }
      return AXI_OKAY;
    }
    case REG_INTAKE_LEAD:
      m.intake_lead = (int)(((uint32_t)m.intake_lead & ~bytes) | (value & bytes)) & 0xFFFF;
      return AXI_OKAY;
    default:
      return AXI_SLVERR;
  }
}

int dn_m_axil_read(long long cycle, int addr, int *data, int *known) {
  uint32_t value = 0;
  uint32_t mask = 0xFFFFFFFFu;

  advance(cycle);
  *data = 0;
  *known = 0;
  if (addr & 3) {
    return AXI_SLVERR;
  }

  if (addr >= REG_SH_DESC_BASE && addr < REG_SH_DESC_BASE + 16 * NALLOC) {
    int offset = addr - REG_SH_DESC_BASE;
    value = desc_word(&m.shadow.alloc[offset / 16], (offset % 16) / 4);
  } else if (addr >= REG_ACT_DESC_BASE && addr < REG_ACT_DESC_BASE + 16 * NALLOC) {
    int offset = addr - REG_ACT_DESC_BASE;
    value = desc_word(&m.active.alloc[offset / 16], (offset % 16) / 4);
  } else if (addr >= REG_SH_NRB && addr < REG_ACT_NRB) {
    value = global_word(&m.shadow, (addr - REG_SH_NRB) / 4);
  } else if (addr >= REG_ACT_NRB && addr < REG_ACT_NRB + 16) {
    value = global_word(&m.active, (addr - REG_ACT_NRB) / 4);
  } else if (addr >= REG_CTR_BASE && addr < REG_CTR_BASE + 4 * NCTR) {
    int index = (addr - REG_CTR_BASE) / 4;
    int bits;
    value = m.counter[index];
    dn_m_counter(index, &bits);
    mask = (uint32_t)bits;

    // A read in the cycle after a clear still shows the counts before it, which the model keeps
    // only for counters 12 to 14
    if ((index < CTR_SHADOW_LOCKED || index > CTR_COMMIT_REJECTED) && m.ctr_clear_cycle >= 0 &&
        cycle == m.ctr_clear_cycle + 1) {
      mask = 0;
    }
  } else {
    switch (addr) {
      case REG_ID:
        value = ID_VALUE;
        break;
      case REG_PARAM:
        value = (uint32_t)m.nant | (uint32_t)m.nlayer << 8 | (uint32_t)m.nrb_max << 16;
        break;
      case REG_VERSION:
        value = VERSION_VALUE;
        break;
      case REG_COMMIT:
      case REG_CTR_CLEAR:
        value = 0;
        break;
      case REG_COMMIT_STATUS:
        value = (uint32_t)m.commit_state | (uint32_t)m.commit_code << 4 |
                (uint32_t)m.commit_alloc << 8 | (uint32_t)m.result_exists << 16;
        break;
      case REG_ESTIMATE:
        value = m.estimate;
        break;
      case REG_SLOT_STATUS:
        value = (uint32_t)m.epoch | (uint32_t)(m.current.valid ? m.current.slot : 0) << 8 |
                (uint32_t)m.boundary_seen << 16;
        break;
      case REG_IRQ_STATUS: {
        int bits;
        value = m.irq_status;
        dn_m_irq_status(&bits);
        mask = (uint32_t)bits;
        break;
      }
      case REG_IRQ_ENABLE:
        value = m.irq_enable;
        break;
      case REG_INTAKE_LEAD:
        value = (uint32_t)m.intake_lead;
        break;
      case REG_ABORT:
        value = abort_state(cycle) > 0;
        if (abort_state(cycle) < 0) {
          mask = 0xFFFFFFFEu;
        }
        break;
      default:
        return AXI_SLVERR;
    }
  }
  *data = (int)value;
  *known = (int)mask;
  return AXI_OKAY;
}

// Slot timing

// Whether the bank of a slot is counted when it expires at a boundary: 1 yes, 0 no, -1 not decided,
// EXPIRY_WAITS when the waiting REs of the slot still in the block decide it as they leave
static int bank_expiry(slot_rec_t *rec, int was_open, long long cycle) {
  int abort_here = rec->aborted && rec->abort_cycle == cycle;
  long long taken_by;

  // An earlier abort freed the bank uncounted, and a slot with no accepted granule takes its bank
  // only after its intake closes. An abort in the boundary cycle frees the bank in the cycle of the
  // expiry, which counts it.
  if ((rec->aborted && !abort_here) || (was_open && rec->first_accept_cycle < 0)) {
    return 0;
  }

  // A bank that the equalizer took is never counted
  if (rec->bank_used == BANK_USED) {
    return 0;
  }

  // An open intake whose granules close no inverter block has no computed granule, so the slot
  // holds no bank when this boundary closes the intake
  if (was_open && rec->block_close_cycle < 0) {
    return 0;
  }

  // The bank is taken at the first computed granule or after the close
  taken_by = was_open ? rec->block_close_cycle : rec->close_cycle;
  if (rec->close_unsure || rec->stall_unsure || (was_open && rec->block_close_unsure) ||
      taken_by + m.weight_latency >= cycle) {
    return -1;
  }

  // An RE whose outcome the model leaves open may have taken the bank
  if (rec->bank_used == BANK_MAYBE_USED) {
    return -1;
  }

  // A waiting RE in the block may have started in the equalizer with the bank. Its beat shows
  // that, unless the abort of this cycle zeroes it.
  if (rec->res_waiting > 0) {
    if (abort_here) {
      return -1;
    }
    rec->expiry_last_serial = rec->last_re_serial;
    return EXPIRY_WAITS;
  }
  return 1;
}

static int expires_at(const slot_rec_t *rec, long long cycle) {
  return rec && rec->used && rec->expire_cycle == cycle;
}

// Count one expiry per boundary, however many banks it frees
static void expiry_count(long long cycle) {
  for (int i = 0; i < SLOT_RING; i++) {
    if (expires_at(m.slots[i], cycle) && m.slots[i]->expiry_counted) {
      return;
    }
  }
  for (int i = 0; i < SLOT_RING; i++) {
    if (expires_at(m.slots[i], cycle)) {
      m.slots[i]->expiry_counted = 1;
      m.slots[i]->expiry_pending = 0;
    }
  }
  count_from(CTR_BANK_EXPIRED, cycle + 1);
}

// Decide a waiting expiry once an RE of its slot has left. The bank was counted unless an RE of
// the slot took it, and a clear after the event cycle drops the count.
static void expiry_settle(slot_rec_t *rec, const re_t *re) {
  if (!rec || !rec->expiry_pending ||
      (rec->bank_used != BANK_USED && re->serial < rec->expiry_last_serial)) {
    return;
  }
  rec->expiry_pending = 0;
  if (rec->bank_used == BANK_USED || m.ctr_clear_cycle > rec->expire_cycle + 1) {
    return;
  }
  if (rec->bank_used == BANK_MAYBE_USED) {
    m.counter_unsure |= 1u << CTR_BANK_EXPIRED;
    return;
  }
  expiry_count(rec->expire_cycle);
}

void dn_m_strobe(long long cycle, int sym_index, int slot_num) {
  slot_rec_t *rec;
  slot_rec_t *expired;
  slot_rec_t *before;
  int banks_freed;
  int banks_unsure;

  advance(cycle);
  if ((sym_index & 0xF) != 0) {
    return;
  }

  // Apply a pending commit
  m.epoch_before = m.epoch;
  if (m.commit_state == COMMIT_PENDING) {
    m.active = m.shadow;
    m.epoch = (m.epoch + 1) & 0xF;
    m.commit_state = COMMIT_IDLE;
    count_from(CTR_COMMIT_APPLIED, cycle + 1);
    raise_irq(IRQ_COMMIT_APPLIED, cycle + 1);
  }
  m.boundary_seen = 1;
  m.boundary_cycle = cycle;
  intake_defer(cycle);

  // Contexts
  m.boundary_serial++;
  m.previous = m.current;
  m.current.valid = 1;
  m.current.slot = slot_num & 0xFF;
  m.current.epoch = m.epoch;
  m.current.serial = m.boundary_serial;

  // New slot record, replacing the oldest
  rec = m.slots[m.boundary_serial % SLOT_RING];
  if (!rec) {
    rec = (slot_rec_t *)calloc(1, sizeof(slot_rec_t));
    m.slots[m.boundary_serial % SLOT_RING] = rec;
  } else {
    // A waiting expiry of a slot record reused here is never decided
    if (rec->used && rec->expiry_pending) {
      m.counter_unsure |= 1u << CTR_BANK_EXPIRED;
    }
    slot_free(rec);
  }
  memset(rec, 0, sizeof(*rec));
  rec->used = 1;
  rec->serial = m.boundary_serial;
  rec->slot = m.current.slot;
  rec->epoch = m.epoch;
  rec->table = m.active;
  rec->start_cycle = cycle;
  rec->expire_cycle = NEVER;
  rec->last_pos = -1;
  rec->timer_from = -1;
  rec->oldest_wait_c0 = -1;
  rec->oldest_wait_from = -1;
  rec->last_re_serial = -1;
  rec->first_accept_cycle = -1;
  rec->first_block_last = -1;
  rec->block_close_cycle = -1;
  build_list(rec);

  // Close and expire every slot whose number the new one passes by 2 or more, modulo 256, oldest
  // first. A skipped slot number expires the slot just made previous at once. REs of an expired
  // slot still in the block may meet the expiry, so they may leave LATE instead of their normal
  // outcome. Counter 15 counts one per boundary, however many banks it frees.
  banks_freed = 0;
  banks_unsure = 0;
  for (long long serial = m.boundary_serial - SLOT_RING + 1; serial < m.boundary_serial; serial++) {
    int was_open;
    int counted;

    expired = slot_by_serial(serial);
    if (!expired || expired->expire_cycle != NEVER ||
        ((m.current.slot - expired->slot) & 0xFF) < 2) {
      continue;
    }
    was_open = expired->intake == INTAKE_OPEN;
    intake_close(expired, cycle);
    expired->expire_cycle = cycle;
    counted = bank_expiry(expired, was_open, cycle);
    banks_freed |= counted == 1;
    banks_unsure |= counted < 0;
    expired->expiry_pending = counted == EXPIRY_WAITS;

    // A bank still held by the expired slot may stall the producer of this slot
    if (!expired->aborted && expired->res_waiting > 0) {
      rec->stall_unsure = 1;
    }
  }
  if (banks_freed) {
    expiry_count(cycle);
  } else if (banks_unsure) {
    m.counter_unsure |= 1u << CTR_BANK_EXPIRED;
    for (int i = 0; i < SLOT_RING; i++) {
      if (expires_at(m.slots[i], cycle)) {
        m.slots[i]->expiry_pending = 0;
      }
    }
  }

  // Closing the intake of the slot before may have opened this one already
  before = slot_by_serial(m.boundary_serial - 1);
  if (rec->intake == INTAKE_WAITING && (!before || before->intake == INTAKE_CLOSED)) {
    intake_open(rec, cycle);
  }
  est_rekind(cycle);
}

int dn_m_active_epoch(long long cycle) {
  if (m.boundary_seen && cycle <= m.boundary_cycle) {
    return m.epoch_before;
  }
  return m.epoch;
}

// Estimates

static int one_beat(void) { return m.nant * m.nlayer == BEAT_LANES; }

// Slot named by a tag among the slots whose intake can still take or drop granules
static slot_rec_t *tagged_slot(int slot_tag) {
  for (long long serial = m.boundary_serial; serial >= m.boundary_serial - 2; serial--) {
    slot_rec_t *rec = slot_by_serial(serial);
    if (rec && !rec->aborted && rec->slot == slot_tag) {
      return rec;
    }
  }
  return NULL;
}

// Cycle in which a first beat is judged: the cycle after its acceptance, and after the judgment of
// the granule before it, moved past the cycle after a boundary or an abort request and past the
// cycles in which an intake opens or closes. A full granule store can delay it further.
static long long judge_cycle(const est_gran_t *g) {
  long long d = max2(g->first_cycle, m.est_judged_last) + 1;
  int blocked;

  do {
    blocked = (m.boundary_seen && d == m.boundary_cycle + 1) ||
              (m.abort_cycle >= 0 && d == m.abort_cycle + 1);
    for (int i = 0; i < SLOT_RING && !blocked; i++) {
      const slot_rec_t *rec = m.slots[i];
      if (!rec || !rec->used || rec->intake == INTAKE_WAITING) {
        continue;
      }
      // Skip the opening of an intake that closed before it, because that intake never opened
      blocked = (d == rec->open_cycle + 2 &&
                 (rec->intake == INTAKE_OPEN || rec->close_cycle >= rec->open_cycle + 1)) ||
                (rec->intake == INTAKE_CLOSED && d == rec->close_cycle + 1);
    }
    d += blocked;
  } while (blocked);
  return d;
}

// A granule that the model cannot place on one side of a close leaves its slot's close, its own
// position and every later granule of the slot undecided
static void slot_unsure(slot_rec_t *rec) {
  rec->later_unsure = 1;
  rec->close_unsure = 1;
  m.data_unsure = 1;
}

// Restart the BUDGET timer with a beat that the intake takes in a cycle
static void timer_take(est_gran_t *g, long long take) {
  slot_rec_t *rec;

  g->take_cycle = max2(g->take_cycle, take);
  if (!g->judged || g->slot_serial < 0) {
    return;
  }
  rec = slot_by_serial(g->slot_serial);
  if (rec && rec->intake == INTAKE_OPEN && g->take_cycle >= rec->timer_from) {
    rec->timer_from = g->take_cycle;
    rec->timer_slack = 0;
  }
}

// List position of an entry in a slot, or -1 when its allocation is disabled or its index is
// beyond the allocation
static int entry_pos(const slot_rec_t *rec, const est_gran_t *g) {
  int alloc = (g->tuser >> 12) & 0xF;
  int index = (g->tuser >> 16) & 0x1FF;

  if (!rec->table.alloc[alloc].enable) {
    return -1;
  }
  if (g->is_cov) {
    return index < rec->cov_count[alloc] ? rec->cov_base[alloc] + index : -1;
  }
  return index < rec->gran_count[alloc] ? rec->gran_base[alloc] + index : -1;
}

// Counter of a dropped entry, counters 7, 8 and 10 taking a covariance entry on counter 22
static int drop_counter(const est_gran_t *g, int verdict) {
  return g->is_cov && verdict != CTR_GRAN_ABORTED ? CTR_COV_DROPPED : verdict;
}

// Judge a first beat by the intake rules, placing the granule in its slot's list. Drops are counted
// once the granule is complete, because a framing drop takes counter 8 in their place.
static void judge(est_gran_t *g, long long cycle) {
  int slot_tag = g->tuser & 0xFF;
  int epoch = (g->tuser >> 8) & 0xF;
  slot_rec_t *rec = open_intake();
  slot_rec_t *current = slot_by_serial(m.current.serial);
  slot_rec_t *tagged;
  long long timer_close;
  int by_timer;
  int pos;

  g->judged = 1;
  g->judge_cycle = cycle;
  g->verdict = CTR_GRAN_OLD;
  m.est_judged_last = cycle;
  if (g->status != DN_M_OK) {
    return;
  }

  // A granule of the current slot closes the intake of the slot before in this cycle, and is
  // judged again once the current intake has opened. It is left unjudged here, because a boundary
  // or an abort request in this cycle, which the model sees later, can still put the opening off.
  if (current && slot_tag == current->slot && rec && rec != current && rec->slot != slot_tag) {
    intake_close(rec, cycle - 1);
    g->judged = 0;
    return;
  }

  // In builds of one beat a granule, one judged within JUDGE_SLACK cycles after a close of the
  // BUDGET timer, which then may come later, could still be taken
  tagged = tagged_slot(slot_tag);
  if (tagged && (tagged->later_unsure ||
                 (one_beat() && tagged->intake == INTAKE_CLOSED && tagged->close_slack &&
                  g->judge_cycle <= tagged->close_cycle + 1 + JUDGE_SLACK))) {
    g->unsure = 1;
    slot_unsure(tagged);
  }

  if (!rec || slot_tag != rec->slot) {
    return;
  }
  if (epoch != rec->epoch) {
    g->verdict = CTR_GRAN_EPOCH;
    return;
  }
  pos = entry_pos(rec, g);
  if (pos < 0 || pos <= rec->last_pos) {
    g->verdict = CTR_GRAN_ORDER;
    return;
  }

  // Mark the skipped positions missing at once. The entry holds its own position only until it
  // ends, so that a copy can still take it if it is dropped.
  if (pos > rec->last_pos + 1) {
    mark_missing(rec, rec->last_pos + 1, pos, g->first_cycle + 2);
  }
  rec->last_pos = pos - 1;
  g->verdict = -1;
  g->slot_serial = rec->serial;
  g->pos = pos;

  // In builds of one beat a granule, a full store could move the judgment past a timed close that
  // is due within JUDGE_SLACK cycles. Where the BUDGET timer gives that close, the granule decides
  // whether it comes, so later granules are undecided too. In other builds only a second beat at
  // or after a timer close shows that the judgment could have come after it.
  timer_close = intake_deadline(rec, &by_timer);
  if (timer_close != NEVER && g->beats == 1 && timer_close + 1 <= g->judge_cycle + JUDGE_SLACK) {
    g->unsure = 1;
    m.data_unsure = 1;
    if (by_timer) {
      slot_unsure(rec);
    }
  }
  g->timer_close = by_timer ? timer_close + 1 : NEVER;

  // The intake takes the first beat in this cycle
  timer_take(g, g->judge_cycle);
  rec->timer_slack = g->beats == 1;
}

// A dropped granule that may have been taken leaves its position undecided
static void drop_unsure(const est_gran_t *g) {
  slot_rec_t *rec = tagged_slot(g->tuser & 0xFF);
  int pos;

  if (!g->unsure || !rec) {
    return;
  }
  pos = entry_pos(rec, g);
  if (pos >= 0 && rec->state[pos] != GRAN_ACCEPTED) {
    rec->state[pos] = GRAN_UNSURE;
  }
}

// Covariance and IRC weights

// Keep an accepted covariance entry and invert its group
static void cov_accept(slot_rec_t *rec, int pos, const alloc_t *d, const int32_t *raw) {
  cov_group_t *group = (cov_group_t *)calloc(1, sizeof(cov_group_t));
  uint32_t flags = dn_cov_invert(m.nant, d->ant_mask, d->noise_var, rec->table.det_floor,
                                 (const uint32_t *)raw, &group->inverse);

  group->singular = (flags & DN_GFLAG_NEAR_SINGULAR) != 0;
  free(rec->cov[pos]);
  rec->cov[pos] = group;
}

// Weights of an IRC granule from the inverse of its group. Returns 1 when the model cannot decide
// them. A missing group gives a bank entry with COV_MISSING alone and SINR 0 on every layer.
static int irc_granule(slot_rec_t *rec, int group, const alloc_t *d, const int32_t *h,
                       dn_granule_t *out) {
  static const int32_t no_inverse[DN_NANT_LIMIT][DN_NANT_LIMIT][2] = {{{0}}};
  const cov_group_t *cov = rec->cov[group];

  if (rec->state[group] == GRAN_MISSING) {
    dn_granule_irc(m.nant, m.nlayer, d->layers, d->ant_mask, rec->table.det_floor, h, no_inverse,
                   0, 0, 1, out);
    return 0;
  }
  if (rec->state[group] != GRAN_ACCEPTED || !cov) {
    dn_granule_irc(m.nant, m.nlayer, d->layers, d->ant_mask, rec->table.det_floor, h, no_inverse,
                   0, 0, 1, out);
    return 1;
  }
  dn_granule_irc(m.nant, m.nlayer, d->layers, d->ant_mask, rec->table.det_floor, h,
                 cov->inverse.q, cov->inverse.qexp, cov->singular, 0, out);
  return 0;
}

// A whole granule whose first beat has been judged
static void granule_done(est_gran_t *g) {
  int slot_tag = g->tuser & 0xFF;
  int epoch = (g->tuser >> 8) & 0xF;
  int alloc = (g->tuser >> 12) & 0xF;
  long long first_cycle = g->first_cycle;
  long long last_cycle = g->last_cycle;
  slot_rec_t *rec;
  slot_rec_t *gone;
  const alloc_t *d;
  int pos = g->pos;
  int unsure = g->unsure;
  int in_progress;

  // A granule that started before the abort cycle and ends in it or later was decided at its
  // first beat
  in_progress = m.abort_cycle >= 0 && first_cycle < m.abort_cycle &&
                last_cycle >= m.abort_cycle;
  gone = aborted_context(slot_tag);
  if (gone && last_cycle >= gone->abort_cycle) {
    int gone_pos = entry_pos(gone, g);
    if (first_cycle >= gone->abort_cycle) {
      count(CTR_GRAN_ABORTED, 1);
      return;
    }
    if (gone->intake == INTAKE_CLOSED && gone->close_cycle < gone->abort_cycle) {
      count(drop_counter(g, CTR_GRAN_OLD), 1);
    } else if (epoch != gone->epoch) {
      count(drop_counter(g, CTR_GRAN_EPOCH), 1);
    } else if (gone_pos < 0 || gone_pos <= gone->last_pos) {
      count(drop_counter(g, CTR_GRAN_ORDER), 1);
    } else {
      count(CTR_GRAN_ABORTED, 1);
      return;
    }
    raise_est_error(first_cycle + 2);
    return;
  }

  // Dropped at the first beat
  if (g->verdict >= 0) {
    drop_unsure(g);
    count(drop_counter(g, g->verdict), 1);
    raise_est_error(first_cycle + 2);
    return;
  }

  // Dropped in progress at a close, which marked its position missing
  rec = slot_by_serial(g->slot_serial);
  if (!rec || rec->intake != INTAKE_OPEN) {
    drop_unsure(g);
    count(drop_counter(g, CTR_GRAN_OLD), 1);
    raise_est_error(rec ? max2(first_cycle, rec->close_cycle) + 2 : first_cycle + 2);
    return;
  }

  // A granule being accepted across an abort is discarded
  if (in_progress) {
    count(CTR_GRAN_ABORTED, 1);
    return;
  }

  // Keep the covariance of an accepted entry for the granules of its group
  rec->last_pos = pos;
  if (g->is_cov) {
    count_event(CTR_COV_ACCEPTED, 1, last_cycle + 2);
    cov_accept(rec, pos, &rec->table.alloc[alloc], g->raw);
    rec->state[pos] = unsure ? GRAN_UNSURE : GRAN_ACCEPTED;
    return;
  }
  if (rec->first_accept_cycle < 0) {
    rec->first_accept_cycle = last_cycle;
    rec->first_block_last = block_last(rec, pos);
  }

  // A block is inverted only once it is closed, so no granule is computed before a granule ends
  // a block. A granule that passes the end of the first block without ending its own leaves the
  // close of that block to timing the documents do not give.
  if (rec->block_close_cycle < 0 && pos >= rec->first_block_last) {
    rec->block_close_cycle = last_cycle;
    rec->block_close_unsure = unsure || pos != block_last(rec, pos);
  }

  // The intake takes a later beat in the cycle after it, and a lone first beat when it is judged
  if (!one_beat()) {
    count_event(CTR_GRAN_ACCEPTED, 1, last_cycle + 2);
  } else {
    count(CTR_GRAN_ACCEPTED, 1);
  }

  // Weights through the bit-accurate path
  d = &rec->table.alloc[alloc];
  rec->weights[pos] = (dn_granule_t *)malloc(sizeof(dn_granule_t));
  if (d->irc) {
    int index = (g->tuser >> 16) & 0x1FF;
    int group = rec->cov_base[alloc] + index * rec->gran_size[alloc] / rec->cov_size[alloc];
    unsure |= irc_granule(rec, group, d, g->h, rec->weights[pos]);
  } else {
    dn_granule(m.nant, m.nlayer, d->layers, d->ant_mask, d->noise_var, rec->table.det_floor, g->h,
               rec->weights[pos]);
  }
  if (rec->weights[pos]->flags & DN_GFLAG_BAD_ARGS) {
    model_error("granule %d of slot %d: %d layers are out of the model's range", pos, rec->slot,
                d->layers);
    unsure = 1;
    m.data_unsure = 1;
  } else if (rec->weights[pos]->flags & DN_GFLAG_NEAR_SINGULAR) {
    count(CTR_GRAN_SINGULAR, 1);
    raise_irq(IRQ_NEAR_SINGULAR, last_cycle);
  }
  rec->state[pos] = unsure ? GRAN_UNSURE : GRAN_ACCEPTED;

  // The last listed granule closes the intake in the cycle after its last beat is taken
  if (pos == rec->gran_total - 1) {
    intake_close(rec, g->take_cycle);
  }
}

// Finish a granule that is judged and complete. A framing drop keeps the position that the
// judgment gave the granule open, after the granules it skipped were marked missing. The interface
// does not say which counter takes a badly framed granule that its first beat would drop for
// another reason, or whether its beats restart the timer. The model counts it on counter 8 alone,
// and lets the beats up to the one that breaks the framing restart the timer once the first beat
// passed.
static void est_finish(est_gran_t *g) {
  if (g->status != DN_M_OK) {
    return;
  }
  if (!g->framed) {
    if (g->broken_cycle > g->first_cycle) {
      count_event(drop_counter(g, CTR_GRAN_ORDER), 1, g->broken_cycle + 2);
    } else {
      count(drop_counter(g, CTR_GRAN_ORDER), 1);
    }
    raise_est_error(g->broken_cycle + 2);
    return;
  }
  granule_done(g);
}

// Finish the granules at the head of the queue in order, those whose last beat came before a
// cycle. A granule ending in cycle c waits for the strobe of c, because the testbench gives the
// beats of a cycle ahead of its strobe and a boundary in c closes an intake in c + 1, which drops
// a granule ending in c.
static int est_retire(long long before) {
  int finished = 0;

  while (m.est_count > 0) {
    est_gran_t *g = &m.est[m.est_head];
    if (!g->judged || !g->complete || g->last_cycle >= before) {
      break;
    }
    est_finish(g);
    m.est_head = (m.est_head + 1) % EST_QUEUE;
    m.est_count--;
    finished++;
  }
  return finished;
}

// Whether an entry is a covariance entry: tuser[25] with IRC set for its allocation in the table of
// its slot. An entry of a slot that is neither the current nor the previous one is a granule.
static int entry_is_cov(int tuser) {
  context_t *contexts[2] = {&m.current, &m.previous};
  int slot_tag = tuser & 0xFF;
  int alloc = (tuser >> 12) & 0xF;

  if (!(tuser >> 25 & 1)) {
    return 0;
  }
  for (int i = 0; i < 2; i++) {
    slot_rec_t *rec = contexts[i]->valid ? slot_by_serial(contexts[i]->serial) : NULL;
    if (rec && rec->slot == slot_tag) {
      return rec->table.alloc[alloc].irc;
    }
  }
  return 0;
}

static int cov_beats(void) { return 1 + (m.nant * (m.nant + 1) / 2 + BEAT_LANES - 1) / BEAT_LANES; }

// Fill a granule's entries or raw words from one beat
static void est_collect(est_gran_t *g, int beat, const int *tdata) {
  if (g->is_cov) {
    memcpy(&g->raw[beat * BEAT_LANES], tdata, BEAT_LANES * sizeof(int32_t));
    return;
  }
  for (int lane = 0; lane < BEAT_LANES; lane++) {
    int e = beat * BEAT_LANES + lane;
    g->h[2 * e] = dn_sext(tdata[lane], 16);
    g->h[2 * e + 1] = dn_sext((uint32_t)tdata[lane] >> 16, 16);
  }
}

// Take the kind of an entry whose first beat came in this boundary cycle again, with the new
// contexts. The entry is judged in the second cycle after the boundary at the earliest, when the
// block no longer holds the table of a slot that lost its context here, so such an entry is a
// channel granule.
static void est_rekind(long long cycle) {
  est_gran_t *g;
  int is_cov;

  if (m.est_count == 0) {
    return;
  }
  g = &m.est[(m.est_head + m.est_count - 1) % EST_QUEUE];
  if (g->first_cycle != cycle || g->judged || g->status != DN_M_OK) {
    return;
  }
  is_cov = entry_is_cov(g->tuser);
  if (is_cov == g->is_cov) {
    return;
  }

  // Refill the first beat and frame the entry again
  g->is_cov = is_cov;
  g->beats = is_cov ? cov_beats() : m.nant * m.nlayer / BEAT_LANES;
  memset(g->h, 0, sizeof(g->h));
  memset(g->raw, 0, sizeof(g->raw));
  est_collect(g, 0, g->first_words);
  g->broken_cycle = 0;
  if (g->complete) {
    g->framed = g->beats == 1;
    if (!g->framed) {
      g->broken_cycle = cycle;
    }
  } else if (g->beats == 1) {
    g->broken_cycle = cycle;
  }
}

int dn_m_est_beat(long long cycle, const int *tdata, int tlast, int tuser) {
  int beats;
  int status = DN_M_OK;
  est_gran_t *g;

  advance(cycle);
  m.settled = 0;

  // First beat: a granule of a later slot must wait for its boundary
  if (m.est_beats == 0) {
    int slot_tag = tuser & 0xFF;
    int ahead = m.current.valid ? ((slot_tag - m.current.slot) & 0xFF) : 1;
    if (m.est_count == EST_QUEUE) {
      model_error("more than %d estimate granules wait for their judgment in cycle %lld",
                  EST_QUEUE, cycle);
      return DN_M_ERROR;
    }
    g = &m.est[(m.est_head + m.est_count) % EST_QUEUE];
    m.est_count++;
    memset(g, 0, sizeof(*g));
    g->status = DN_M_OK;
    g->tuser = tuser;
    g->first_cycle = cycle;
    g->take_cycle = -1;
    g->judge_cycle = -1;
    g->slot_serial = -1;
    g->pos = -1;
    g->timer_close = NEVER;
    g->is_cov = entry_is_cov(tuser);
    g->beats = g->is_cov ? cov_beats() : m.nant * m.nlayer / BEAT_LANES;
    if (ahead >= 1 && ahead <= 127) {
      model_error("estimate for slot %d accepted in cycle %lld before its slot began", slot_tag,
                  cycle);
      g->status = DN_M_EARLY;
      status = DN_M_EARLY;
    }
  }
  g = &m.est[(m.est_head + m.est_count - 1) % EST_QUEUE];
  beats = g->beats;

  // Collect the entries, a covariance entry as raw words
  if (m.est_beats == 0) {
    memcpy(g->first_words, tdata, BEAT_LANES * sizeof(int32_t));
  }
  if (m.est_beats < beats) {
    est_collect(g, m.est_beats, tdata);
  }

  // The intake takes a later beat in the cycle after it, and each beat up to the one where the
  // tlast is due restarts the timer. The intake takes the first beat when it is judged, before the
  // second beat is accepted, so a second beat at or after a timer close leaves the granule open.
  if (m.est_beats > 0 && m.est_beats < beats) {
    if (m.est_beats == 1 && g->judged && g->slot_serial >= 0 && cycle >= g->timer_close) {
      slot_rec_t *rec = slot_by_serial(g->slot_serial);
      g->unsure = 1;
      if (rec) {
        slot_unsure(rec);
      }
    }
    timer_take(g, cycle + 1);
  }
  m.est_beats++;
  if (m.est_beats == beats && !tlast) {
    g->broken_cycle = cycle;
  }
  if (!tlast) {
    return status;
  }

  // A granule framed wrong is dropped. The beat that breaks the framing is its tlast when the tlast
  // is early, and the beat where the tlast was due when it is late. Where that is a later beat, the
  // intake takes it in the cycle after its acceptance, so the event is two cycles after it.
  g->framed = m.est_beats == beats;
  if (m.est_beats < beats) {
    g->broken_cycle = cycle;
  }
  g->last_cycle = cycle;
  g->complete = 1;
  m.est_beats = 0;
  return status;
}

// Samples

static void queue_push(const re_t *re) {
  if (m.queue_count == RE_QUEUE) {
    model_error("more than %d REs expected and not yet output", RE_QUEUE);
    return;
  }
  m.queue[(m.queue_head + m.queue_count) % RE_QUEUE] = *re;
  m.queue_count++;
}

// A truncated RE is one whose sample tlast came before its last beat. It ends its symbol, waits
// for no weights and leaves zeroed with TRUNCATED as the last RE of its allocation. A tlast on the
// last beat of any other RE ends the symbol there, and that RE leaves with tlast. REs past the
// carrier, after a late or missing tlast, are uncovered.
static void re_done(long long cycle, int tlast, int truncated) {
  int slot_tag = m.smp_tuser & 0xFF;
  int sym = (m.smp_tuser >> 8) & 0xF;
  int epoch = (m.smp_tuser >> 12) & 0xF;
  context_t *ctx = NULL;
  slot_rec_t *rec;
  re_t re;
  int prb;
  int alloc = -1;

  memset(&re, 0, sizeof(re));
  re.slot_tag = slot_tag;
  re.sym = sym;
  re.serial = m.re_serial++;
  re.accept_cycle = cycle;
  re.buffered_at = -1;
  re.truncated = truncated;
  memcpy(re.y, m.smp_y, sizeof(re.y));

  // Match a slot context
  if (m.current.valid && m.current.slot == slot_tag) {
    ctx = &m.current;
  } else if (m.previous.valid && m.previous.slot == slot_tag) {
    ctx = &m.previous;
  }
  rec = ctx ? slot_by_serial(ctx->serial) : NULL;
  m.last_re_uncovered = 0;
  if (!rec) {
    re.kind = RE_UNKNOWN;
    re.tlast = tlast;
    re.epoch = m.epoch;
    queue_push(&re);
    return;
  }
  re.aborted = rec->aborted;

  // Find the allocation that covers the RE
  prb = m.smp_re_index / SC_PER_PRB;
  for (int a = 0; a < NALLOC; a++) {
    const alloc_t *d = &rec->table.alloc[a];
    if (d->enable && prb >= d->prb_start && prb < d->prb_start + d->prb_count) {
      alloc = a;
      break;
    }
  }
  if (alloc < 0) {
    count_event(CTR_RE_UNCOVERED, 1, cycle + 4);
    m.last_re_uncovered = 1;
    m.last_uncovered_cycle = cycle;
    return;
  }

  {
    const alloc_t *d = &rec->table.alloc[alloc];
    re.alloc = alloc;
    re.layers = d->layers;
    re.pos = rec->gran_base[alloc] + (prb - d->prb_start) / rec->gran_size[alloc];
    re.tlast = tlast || m.smp_re_index == (d->prb_start + d->prb_count) * SC_PER_PRB - 1;
  }
  re.slot_serial = rec->serial;
  re.epoch = rec->epoch;
  re.deadline = m.smp_symbol_c0 + rec->table.budget;

  if (epoch != rec->epoch) {
    re.kind = RE_MISMATCH;
  } else if (truncated) {
    re.kind = RE_TRUNCATED;
  } else {
    re.kind = RE_WAITING;
    rec->res_waiting++;
    if (rec->oldest_wait_c0 < 0) {
      rec->oldest_wait_c0 = m.smp_symbol_c0;
      rec->oldest_wait_from = cycle;
    }
  }
  rec->res_queued++;
  rec->last_re_serial = re.serial;
  queue_push(&re);
}

int dn_m_smp_beat(long long cycle, const int *tdata, int tlast, int tuser) {
  int beats = (m.nant + BEAT_LANES - 1) / BEAT_LANES;
  int status = DN_M_OK;

  advance(cycle);
  m.settled = 0;

  if (m.smp_beat == 0) {
    m.smp_tuser = tuser & 0xFFFF;
    if (m.smp_re_index == 0) {
      m.smp_symbol_c0 = cycle;
    }
  } else if ((tuser & 0xFFFF) != m.smp_tuser) {
    model_error("sample TUSER changed within an RE in cycle %lld", cycle);
    status = DN_M_ERROR;
  }

  for (int lane = 0; lane < BEAT_LANES; lane++) {
    int antenna = m.smp_beat * BEAT_LANES + lane;
    if (antenna < m.nant) {
      m.smp_y[2 * antenna] = dn_sext(tdata[lane], 16);
      m.smp_y[2 * antenna + 1] = dn_sext((uint32_t)tdata[lane] >> 16, 16);
    }
  }
  m.smp_beat++;

  if (m.smp_beat < beats && !tlast) {
    return status;
  }

  // Lanes of the beats that a truncated RE never had read as zero, and its output is zeroed anyway
  if (m.smp_beat < beats) {
    for (int antenna = m.smp_beat * BEAT_LANES; antenna < m.nant; antenna++) {
      m.smp_y[2 * antenna] = 0;
      m.smp_y[2 * antenna + 1] = 0;
    }
  }
  re_done(cycle, tlast, m.smp_beat < beats);
  m.smp_beat = 0;
  m.smp_re_index = tlast ? 0 : m.smp_re_index + 1;
  return status;
}

// Output

static void pack_user(int *tuser, const uint32_t *sinr, int epoch, int flags, int alloc, int sym,
                      int slot, int layers) {
  for (int i = 0; i < 4; i++) {
    tuser[i] = (int)((sinr[2 * i] & 0xFFFF) | (sinr[2 * i + 1] & 0xFFFF) << 16);
  }
  tuser[4] = (int)((uint32_t)(epoch & 0xF) | (uint32_t)(flags & 0xFF) << 4 |
                   (uint32_t)(alloc & 0xF) << 12 | (uint32_t)(sym & 0xF) << 16 |
                   (uint32_t)(slot & 0xFF) << 20 | (uint32_t)(layers & 0xF) << 28);
}

// Decide whether the weights of an RE's slot were usable at its deadline: 1 late, 0 not, -1 unsure,
// LATE_EITHER when it may have met the expiry of its bank
static int re_late(const re_t *re, const slot_rec_t *rec, long long out_cycle) {
  long long limit = re->deadline < rec->expire_cycle ? re->deadline : rec->expire_cycle;
  int late;

  // An RE that arrives once its slot's bank has expired, or still waits in the buffer in the cycle
  // of the expiry or later, never gets weights
  if (re->accept_cycle >= rec->expire_cycle || re->buffered_at > rec->expire_cycle) {
    return 1;
  }
  if (out_cycle < re->deadline) {
    late = 0;
  } else if (rec->intake != INTAKE_CLOSED || rec->close_cycle >= limit) {
    return 1;
  } else if (rec->close_unsure || rec->stall_unsure) {
    return -1;
  } else {
    late = rec->close_cycle + m.weight_latency < limit ? 0 : -1;
  }

  // An RE that leaves after the expiry is late unless it started in the equalizer before it,
  // which the ports do not show. REs start in arrival order, so once one has left late every
  // later RE of its slot must too.
  if (late == 0 && out_cycle > rec->expire_cycle + 1) {
    return rec->expiry_late ? 1 : LATE_EITHER;
  }
  return late;
}

static void outcome_zero(outcome_t *o, const re_t *re, int flags) {
  static const uint32_t no_sinr[DN_NLAYER_LIMIT] = {0};

  memset(o, 0, sizeof(*o));
  o->kind = DN_M_OUT_EXACT;
  o->tlast = re->tlast;
  for (int i = 0; i < 5; i++) {
    o->tuser_known[i] = -1;
  }
  pack_user(o->tuser, no_sinr, re->epoch, flags, re->alloc, re->sym, re->slot_tag, re->layers);
}

static void outcome_late(outcome_t *o, const re_t *re) {
  outcome_zero(o, re, FLAG_LATE);
  o->counters = 1u << CTR_RE_LATE;
  o->irqs = 1u << IRQ_LATE;
}

// Only the identity of the RE is decided
static void outcome_open(outcome_t *o, const re_t *re) {
  outcome_zero(o, re, 0);
  o->kind = DN_M_OUT_AMBIGUOUS;
  for (int i = 0; i < 4; i++) {
    o->tuser_known[i] = 0;
  }
  o->tuser_known[4] = (int)0xFFFFF00Fu;
}

// Outcome of an RE as if no abort had happened. Returns 1 when the RE may leave LATE instead,
// because its bank expired while it was in the block.
static int normal_outcome(const re_t *re, slot_rec_t *rec, long long cycle, outcome_t *o) {
  int late;
  int state;

  if (re->kind == RE_MISMATCH) {
    outcome_zero(o, re, FLAG_EPOCH_MISMATCH | (re->truncated ? FLAG_TRUNCATED : 0));
    o->counters = 1u << CTR_RE_EPOCH | (re->truncated ? 1u << CTR_RE_TRUNCATED : 0);
    o->irqs = 1u << IRQ_EPOCH_MISMATCH;
    return 0;
  }
  if (re->kind == RE_TRUNCATED) {
    outcome_zero(o, re, FLAG_TRUNCATED);
    o->counters = 1u << CTR_RE_TRUNCATED;
    return 0;
  }

  late = rec ? re_late(re, rec, cycle) : -1;
  state = rec && (late == 0 || late == LATE_EITHER) ? rec->state[re->pos] : GRAN_UNSURE;

  // Late, missing or equalized
  if (late == 1) {
    outcome_late(o, re);
    return 0;
  }
  if (late != -1 && state == GRAN_MISSING) {
    outcome_zero(o, re, FLAG_EST_MISSING);
    o->counters = 1u << CTR_RE_MISSING;
    return late == LATE_EITHER;
  }
  if (late != -1 && state == GRAN_ACCEPTED && (rec->weights[re->pos]->flags & DN_GFLAG_COV_MISSING)) {
    outcome_zero(o, re, FLAG_COV_MISSING);
    o->counters = 1u << CTR_RE_COV_MISSING;
    return late == LATE_EITHER;
  }
  if (late != -1 && state == GRAN_ACCEPTED) {
    const dn_granule_t *g = rec->weights[re->pos];
    int32_t out[2 * DN_NLAYER_LIMIT];
    int flags = 0;
    outcome_zero(o, re, 0);
    dn_equalize(m.nant, re->layers, &g->w[0][0][0], g->wexp, rec->table.out_shift, re->y, out);
    for (int l = 0; l < DN_NLAYER_LIMIT; l++) {
      o->tdata[l] = (int)(((uint32_t)out[2 * l] & 0xFFFF) | ((uint32_t)out[2 * l + 1] << 16));
    }
    if (g->flags & DN_GFLAG_NEAR_SINGULAR) {
      flags |= FLAG_NEAR_SINGULAR;
    }
    pack_user(o->tuser, g->sinr, re->epoch, flags, re->alloc, re->sym, re->slot_tag, re->layers);
    o->counters = 1u << CTR_RE_EQUALIZED;
    return late == LATE_EITHER;
  }

  // Outcome depends on a latency the interface leaves open
  outcome_open(o, re);
  return 0;
}

// An RE that leaves equalized or missing has taken the bank of its slot, and one whose outcome the
// model leaves open may have. An RE that leaves late, truncated or with another epoch never takes it.
static void bank_take(slot_rec_t *rec, const re_t *re, const outcome_t *o) {
  if (!rec || re->kind != RE_WAITING) {
    return;
  }
  if (o->counters & (1u << CTR_RE_EQUALIZED | 1u << CTR_RE_MISSING | 1u << CTR_RE_COV_MISSING)) {
    rec->bank_used = BANK_USED;
  } else if (o->kind == DN_M_OUT_AMBIGUOUS && rec->bank_used == BANK_UNUSED) {
    rec->bank_used = BANK_MAYBE_USED;
  }
}

// An aborted RE leaves zeroed, so it may have started in the equalizer with the bank unless it
// was still waiting at the expiry
static void bank_take_aborted(slot_rec_t *rec, const re_t *re) {
  if (rec && re->kind == RE_WAITING && rec->bank_used == BANK_UNUSED &&
      re->accept_cycle < rec->expire_cycle && re->buffered_at <= rec->expire_cycle) {
    rec->bank_used = BANK_MAYBE_USED;
  }
}

static int outcome_take(const outcome_t *o, long long cycle, int *tdata, int *tlast, int *tuser,
                        int *tuser_known) {
  count_event(CTR_RE_OUT, 1, cycle);
  for (int i = 0; i < NCTR; i++) {
    if (o->counters >> i & 1) {
      count_event(i, 1, cycle);
    }
  }
  for (int bit = 0; bit < NIRQ; bit++) {
    if (o->irqs >> bit & 1) {
      raise_irq(bit, cycle);
    }
  }
  if (o->kind == DN_M_OUT_AMBIGUOUS) {
    m.data_unsure = 1;
  }
  memcpy(tdata, o->tdata, sizeof(o->tdata));
  memcpy(tuser, o->tuser, sizeof(o->tuser));
  memcpy(tuser_known, o->tuser_known, sizeof(o->tuser_known));
  *tlast = o->tlast;
  return o->kind;
}

int dn_m_out_next(long long cycle, int *tdata, int *tlast, int *tuser, int *tuser_known) {
  outcome_t outcome;
  re_t re;
  slot_rec_t *rec;
  int grace;

  advance(cycle);
  memset(tdata, 0, 8 * sizeof(int));
  memset(tuser, 0, 5 * sizeof(int));
  memset(tuser_known, 0, 5 * sizeof(int));
  *tlast = -1;
  if (m.either_open) {
    model_error("output beat in cycle %lld before the previous one was resolved", cycle);
  }
  if (m.queue_count == 0) {
    model_error("output beat in cycle %lld with no RE expected", cycle);
    return DN_M_OUT_NONE;
  }
  re = m.queue[m.queue_head];
  m.queue_head = (m.queue_head + 1) % RE_QUEUE;
  m.queue_count--;

  // The last RE in the block at an abort sets its completion
  if (m.abort_active && re.serial == m.abort_last_serial) {
    abort_hold_done(cycle, m.abort_uncovered_tail);
  }

  // Up to two REs, the first to leave after an abort, may already be past the zeroing point. A
  // beat in the cycle of the abort write is on the port already and does not use one up.
  grace = m.abort_grace_open && (m.abort_grace_left > 0 || cycle == m.abort_cycle);
  if (m.abort_grace_left > 0 && cycle > m.abort_cycle) {
    m.abort_grace_left--;
  }

  // Unknown slot
  if (re.kind == RE_UNKNOWN) {
    outcome_zero(&outcome, &re, FLAG_UNKNOWN_SLOT | (re.truncated ? FLAG_TRUNCATED : 0));
    outcome.counters = 1u << CTR_RE_UNKNOWN | (re.truncated ? 1u << CTR_RE_TRUNCATED : 0);
    outcome.irqs = 1u << IRQ_UNKNOWN_SLOT;
    return outcome_take(&outcome, cycle, tdata, tlast, tuser, tuser_known);
  }

  rec = slot_by_serial(re.slot_serial);
  if (rec) {
    rec->res_queued--;
  }
  if (rec && re.kind == RE_WAITING) {
    rec->res_waiting--;
  }
  if (!re.aborted) {
    // Let the beat show whether the RE met the expiry of its bank
    if (normal_outcome(&re, rec, cycle, &outcome)) {
      m.either_normal = outcome;
      outcome_late(&m.either_late, &re);
      m.either_re = re;
      m.either_cycle = cycle;
      m.either_expiry = 1;
      m.either_open = 1;
      return DN_M_OUT_EITHER;
    }
    bank_take(rec, &re, &outcome);
    expiry_settle(rec, &re);
    return outcome_take(&outcome, cycle, tdata, tlast, tuser, tuser_known);
  }

  // An aborted RE keeps only EPOCH_MISMATCH beside ABORTED
  if (re.kind == RE_MISMATCH) {
    outcome_zero(&outcome, &re, FLAG_ABORTED | FLAG_EPOCH_MISMATCH);
    outcome.counters = 1u << CTR_RE_ABORTED | 1u << CTR_RE_EPOCH;
    outcome.irqs = 1u << IRQ_EPOCH_MISMATCH;
  } else {
    outcome_zero(&outcome, &re, FLAG_ABORTED);
    outcome.counters = 1u << CTR_RE_ABORTED;
  }
  if (grace && re.accept_cycle < m.abort_cycle) {
    if (normal_outcome(&re, rec, cycle, &m.either_normal)) {
      outcome_open(&m.either_normal, &re);
    }
    m.either_re = re;
    m.either_aborted = outcome;
    m.either_cycle = cycle;
    m.either_expiry = 0;
    m.either_open = 1;
    return DN_M_OUT_EITHER;
  }
  m.abort_grace_open = 0;
  bank_take_aborted(rec, &re);
  expiry_settle(rec, &re);
  return outcome_take(&outcome, cycle, tdata, tlast, tuser, tuser_known);
}

int dn_m_out_resolve(int flags, int *tdata, int *tlast, int *tuser, int *tuser_known) {
  slot_rec_t *rec;

  if (!m.either_open) {
    model_error("output resolved with no open choice");
    return DN_M_OUT_NONE;
  }
  m.either_open = 0;
  rec = m.either_re.kind == RE_UNKNOWN ? NULL : slot_by_serial(m.either_re.slot_serial);
  if (m.either_expiry) {
    m.either_expiry = 0;
    if (flags & FLAG_LATE) {
      if (rec) {
        rec->expiry_late = 1;
      }
      expiry_settle(rec, &m.either_re);
      return outcome_take(&m.either_late, m.either_cycle, tdata, tlast, tuser, tuser_known);
    }
    bank_take(rec, &m.either_re, &m.either_normal);
    expiry_settle(rec, &m.either_re);
    return outcome_take(&m.either_normal, m.either_cycle, tdata, tlast, tuser, tuser_known);
  }
  if (flags & FLAG_ABORTED) {
    m.abort_grace_open = 0;
    bank_take_aborted(rec, &m.either_re);
    expiry_settle(rec, &m.either_re);
    return outcome_take(&m.either_aborted, m.either_cycle, tdata, tlast, tuser, tuser_known);
  }
  bank_take(rec, &m.either_re, &m.either_normal);
  expiry_settle(rec, &m.either_re);
  return outcome_take(&m.either_normal, m.either_cycle, tdata, tlast, tuser, tuser_known);
}

int dn_m_out_pending(void) { return m.queue_count; }

void dn_m_smp_stall(long long cycle) {
  int full = m.nrb_max * SC_PER_PRB - (m.smp_beat > 0);

  advance(cycle);

  // With the newest REs all of the waiting kind, the buffer holds those. An RE whose first beats
  // are in, and an uncovered RE for a few cycles until it is consumed, may hold a place too.
  if (m.abort_active || m.queue_count < full || cycle <= m.last_uncovered_cycle + UNCOVERED_HOLD) {
    return;
  }
  for (int k = 0; k < full; k++) {
    const re_t *re = &m.queue[(m.queue_head + m.queue_count - 1 - k) % RE_QUEUE];
    if (re->kind != RE_WAITING || re->aborted) {
      return;
    }
  }
  for (int k = 0; k < full; k++) {
    m.queue[(m.queue_head + m.queue_count - 1 - k) % RE_QUEUE].buffered_at = cycle;
  }
}

long long dn_m_estimate(void) { return m.estimate_reached ? m.estimate_result : -1; }

long long dn_m_estimate_whole(int layers, int gran_code, int nrb) {
  table_t t;
  int over_alloc;

  memset(&t, 0, sizeof(t));
  t.nrb = nrb;
  t.budget = ESTIMATE_MAX;
  t.alloc[0].enable = 1;
  t.alloc[0].layers = layers;
  t.alloc[0].gran = gran_code;
  t.alloc[0].prb_count = nrb;
  return estimate_cycles(&t, &over_alloc);
}

int dn_m_commit_result(int *code, int *alloc) {
  *code = m.commit_result;
  *alloc = m.commit_result == VAL_OK ? 0 : m.result_alloc;
  return m.commit_state != COMMIT_IDLE || m.result_exists;
}

// Counters and interrupts

void dn_m_settle(long long cycle) {
  advance(cycle);
  m.settled = 1;
}

static int data_known(void) { return m.settled && !m.data_unsure && m.queue_count == 0; }

int dn_m_counter(int index, int *known) {
  if (index < 0 || index >= NCTR) {
    *known = 0;
    return 0;
  }
  *known = index >= CTR_SHADOW_LOCKED && index <= CTR_COMMIT_REJECTED ? -1 : 0;
  if (data_known() || (index == CTR_ABORT_DONE && !m.abort_active)) {
    *known = -1;
  }
  if (m.counter_unsure >> index & 1 || (index == CTR_ABORT_DONE && m.abort_active)) {
    *known = 0;
  }
  return (int)ctr_eventual(index);
}

int dn_m_irq_status(int *known) {
  uint32_t bits = data_known() ? IRQ_ALL : IRQ_CONTROL_MASK;

  if (!m.abort_active) {
    bits |= 1u << IRQ_ABORT_DONE;
  }
  *known = (int)(bits & ~m.irq_unsure & ~(m.abort_active ? 1u << IRQ_ABORT_DONE : 0));
  return (int)irq_eventual();
}

int dn_m_errors(void) { return m.errors; }

const char *dn_m_message(void) { return m.message; }

// Setup

void dn_m_set_build(int eq_ant_per_cycle, int gram_macs, int filt_macs, int inv_ii) {
  m.eq_ant_per_cycle = eq_ant_per_cycle;
  m.gram_macs = gram_macs;
  m.filt_macs = filt_macs;
  m.inv_ii = inv_ii;
}

void dn_m_set_latency(int weight_latency) { m.weight_latency = weight_latency; }

void dn_m_reset(void) {
  for (int i = 0; i < SLOT_RING; i++) {
    if (m.slots[i]) {
      slot_free(m.slots[i]);
    }
  }
  table_reset(&m.shadow);
  table_reset(&m.active);
  m.irq_status = 0;
  m.irq_enable = 0;
  for (int bit = 0; bit < NIRQ; bit++) {
    m.irq_event_cycle[bit] = -1;
    m.irq_clear_cycle[bit] = -1;
  }
  m.irq_queued = 0;
  m.now = 0;
  m.intake_lead = LEAD_RESET;
  memset(m.counter, 0, sizeof(m.counter));
  m.ctr_queued = 0;
  m.ctr_clear_cycle = -1;
  m.data_unsure = 0;
  m.counter_unsure = 0;
  m.irq_unsure = 0;
  m.settled = 0;
  m.abort_active = 0;
  m.abort_cycle = -1;
  m.abort_last_serial = -1;
  m.abort_done_first = -1;
  m.abort_done_last = -1;
  m.last_re_uncovered = 0;
  m.abort_uncovered_tail = 0;
  m.abort_grace_left = 0;
  m.abort_grace_open = 0;
  m.either_open = 0;
  m.either_expiry = 0;
  m.last_uncovered_cycle = -NEVER;
  m.commit_state = COMMIT_IDLE;
  m.commit_cycle = 0;
  m.commit_code = 0;
  m.commit_result = 0;
  m.commit_alloc = 0;
  m.result_alloc = 0;
  m.result_exists = 0;
  m.estimate_reached = 0;
  m.estimate_result = 0;
  m.estimate = 0;
  m.epoch = 0;
  m.epoch_before = 0;
  m.boundary_seen = 0;
  m.boundary_cycle = -1;
  memset(&m.current, 0, sizeof(m.current));
  memset(&m.previous, 0, sizeof(m.previous));
  m.current.serial = -1;
  m.previous.serial = -1;
  m.boundary_serial = 0;
  m.est_beats = 0;
  m.est_head = 0;
  m.est_count = 0;
  m.est_judged_last = -1;
  m.smp_beat = 0;
  m.smp_re_index = 0;
  m.queue_head = 0;
  m.queue_count = 0;
  m.re_serial = 0;
}

int dn_m_init(int nant, int nlayer, int nrb_max) {
  if (nant < 1 || nant > DN_NANT_LIMIT || nlayer < 1 || nlayer > DN_NLAYER_LIMIT ||
      nant * nlayer % BEAT_LANES != 0 || nrb_max < 1 || nrb_max > NRB_LIMIT) {
    model_error("unsupported build: %d antennas, %d layers, %d PRBs", nant, nlayer, nrb_max);
    return -1;
  }
  m.nant = nant;
  m.nlayer = nlayer;
  m.nrb_max = nrb_max;
  m.weight_latency = 4096;
  m.errors = 0;
  m.message[0] = 0;
  if (!m.queue) {
    m.queue = (re_t *)calloc(RE_QUEUE, sizeof(re_t));
  }
  dn_m_reset();
  return 0;
}
