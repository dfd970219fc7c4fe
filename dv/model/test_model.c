// Transaction model self-test

// Testbench builds link every C file of this folder, so the program is only
// compiled when DN_TEST_MAIN is defined.
#ifdef DN_TEST_MAIN

#include <stdio.h>
#include <string.h>

#include "dn_arith.h"
#include "dn_model.h"

#define NANT 8
#define NLAYER 2
#define NRB 25
#define BUDGET 11880
#define NRB_FULL 273
#define VAL 320

static int passed;
static int failed;
static long long now;

static void check(const char *name, long long got, long long expected) {
  if (got == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got %lld (0x%llx), expected %lld (0x%llx)\n", name, got,
           (unsigned long long)got, expected, (unsigned long long)expected);
  }
}

static int reg_read(int addr, int *known) {
  int data;
  int mask;
  int resp = dn_m_axil_read(now, addr, &data, &mask);

  check("read response", resp, 0);
  if (known) {
    *known = mask;
  }
  return data;
}

static int reg_write(int addr, int data) { return dn_m_axil_write(now, addr, data, 0xF); }

static void boundary(int slot) { dn_m_strobe(now, 0, slot); }

// Register file

static void test_registers(void) {
  int data;
  int known;

  printf("registers\n");
  check("init", dn_m_init(NANT, NLAYER, NRB), 0);
  now = 10;

  // Reset values
  check("ID", reg_read(0x000, NULL), 0x444E4D31);
  check("PARAM", reg_read(0x004, NULL), NANT | NLAYER << 8 | NRB << 16);
  check("VERSION", reg_read(0x008, NULL), 0x00000100);
  check("SH_NRB", reg_read(0x040, NULL), NRB);
  check("SH_BUDGET", reg_read(0x044, NULL), BUDGET);
  check("SH_DET_FLOOR", reg_read(0x048, NULL), 16);
  check("SH_OUT_SHIFT", reg_read(0x04C, NULL), 12);
  check("ACT_NRB", reg_read(0x050, NULL), NRB);
  check("INTAKE_LEAD", reg_read(0x030, NULL), 2048);
  check("COMMIT_STATUS", reg_read(0x014, NULL), 0);
  check("SLOT_STATUS", reg_read(0x018, NULL), 0);
  check("COMMIT reads 0", reg_read(0x010, NULL), 0);
  check("SH_DESC", reg_read(0x100, NULL), 0);

  // Error responses
  check("unmapped read", dn_m_axil_read(now, 0x034, &data, &known), 2);
  check("unmapped write", dn_m_axil_write(now, 0x300, 1, 0xF), 2);
  check("ID write", reg_write(0x000, 1), 2);
  check("ACT write", reg_write(0x050, 1), 2);
  check("CTR write", reg_write(0x080, 1), 2);

  // Byte strobes and reserved bits
  check("strobe write", dn_m_axil_write(now, 0x044, 0x12345678, 0x1), 0);
  check("strobe result", reg_read(0x044, NULL), 0x2E78);
  reg_write(0x100, -1);
  check("desc word 0 fields", reg_read(0x100, NULL), 0x01FF37F1);
  reg_write(0x104, -1);
  check("desc word 1 fields", reg_read(0x104, NULL), 0x1FF);
  reg_write(0x024, 0x1FF);
  check("IRQ_ENABLE", reg_read(0x024, NULL), 0x1FF);
}

// Commit validation, lock and apply

static void shadow_config(int alloc, int layers, int gran, int start, int count, int noise,
                          int mask) {
  int base = 0x100 + 16 * alloc;
  reg_write(base, 1 | layers << 4 | gran << 8 | start << 16);
  reg_write(base + 4, count);
  reg_write(base + 8, noise);
  reg_write(base + 12, mask);
}

static void expect_reject(const char *name, int code, int alloc) {
  long long start = now;
  char label[80];

  check(name, reg_write(0x010, 1), 0);
  now = start + VAL - 1;
  snprintf(label, sizeof(label), "%s validating", name);
  check(label, reg_read(0x014, NULL) & 3, 1);
  now = start + VAL;
  snprintf(label, sizeof(label), "%s status", name);
  check(label, reg_read(0x014, NULL), code << 4 | alloc << 8 | 1 << 16);
  now = start + VAL + 10;
}

static void test_commit(void) {
  int known;
  int data;

  printf("commit\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  now = 100;
  reg_write(0x044, BUDGET);

  // Global and per-allocation faults in index order
  reg_write(0x040, 0);
  expect_reject("nrb zero", 1, 0);
  reg_write(0x040, NRB);
  reg_write(0x048, 1 << 23);
  expect_reject("floor too big", 1, 0);
  reg_write(0x048, 16);
  shadow_config(0, 1, 0, 0, 2, 100, 0xFF);
  shadow_config(3, 3, 0, 4, 2, 100, 0xFF);
  expect_reject("layers above NLAYER", 1, 3);
  shadow_config(3, 2, 3, 4, 2, 100, 0xFF);
  expect_reject("gran 3", 1, 3);
  shadow_config(3, 2, 1, 20, 6, 100, 0xFF);
  expect_reject("prb range", 2, 3);
  shadow_config(3, 2, 1, 4, 2, 100, 0x01);
  expect_reject("layers over antennas", 3, 3);
  shadow_config(3, 2, 1, 1, 2, 100, 0x300);
  expect_reject("masked antennas above NANT", 3, 3);
  shadow_config(3, 2, 1, 1, 2, 100, 0xFF);
  expect_reject("overlap", 4, 3);
  check("rejections counted", reg_read(0x0B8, &known), 8);
  check("rejection counter known", known, -1);
  check("reject irq", dn_m_irq_status(&known) & 2, 2);

  // Clean commit: lock, pending and apply
  shadow_config(3, 2, 1, 4, 2, 100, 0xFF);
  now = 1000;
  check("commit", reg_write(0x010, 1), 0);
  now = 1001;
  check("shadow write locked", reg_write(0x040, 20), 2);
  check("commit while validating", reg_write(0x010, 1), 2);
  now = 1004;
  check("locked writes counted", reg_read(0x0B0, &known), 1);
  now = 1000 + VAL - 1;
  boundary(7);
  check("early boundary keeps epoch", dn_m_active_epoch(1000 + VAL), 0);
  check("still validating", reg_read(0x014, NULL) & 3, 1);
  now = 1000 + VAL;
  check("pending", reg_read(0x014, NULL), 2 | 0 << 4 | 3 << 8 | 1 << 16);
  check("shadow write while pending", reg_write(0x100, 0), 2);
  check("shadow unchanged", reg_read(0x100, NULL), 1 | 1 << 4 | 0 << 16);
  now = 5000;
  check("write in apply cycle", reg_write(0x040, 20), 2);
  check("ACT read in apply cycle", reg_read(0x250 - 0x20, NULL), 0);
  boundary(8);
  check("epoch in boundary cycle", dn_m_active_epoch(5000), 0);
  check("epoch after boundary", dn_m_active_epoch(5001), 1);
  now = 5001;
  check("ACT_DESC after apply", reg_read(0x230, NULL), 1 | 2 << 4 | 1 << 8 | 4 << 16);
  check("ACT_NRB", reg_read(0x050, NULL), NRB);
  check("SLOT_STATUS", reg_read(0x018, NULL), 1 | 8 << 8 | 1 << 16);
  check("COMMIT_STATUS idle", reg_read(0x014, NULL) & 3, 0);
  check("shadow write after apply", reg_write(0x040, NRB), 0);
  check("applied not yet counted", reg_read(0x0B4, &known), 0);
  check("locked write of the apply cycle not yet counted", reg_read(0x0B0, &known), 2);

  // Interrupt status is write-one-to-clear. The applied commit shows from b + 2.
  check("irq status after the boundary", reg_read(0x020, &known) & 0x43, 0x42);
  now = 5002;
  check("irq status", reg_read(0x020, &known) & 0x43, 0x43);
  reg_write(0x020, 0x41);
  check("irq cleared", reg_read(0x020, &known) & 0x43, 0x02);
  check("control irq bits known", known & 0x43, 0x43);
  now = 5003;
  check("applied counted", reg_read(0x0B4, &known), 1);
  check("locked writes", reg_read(0x0B0, &known), 3);

  // COMMIT and CTR_CLEAR act only with byte lane 0 strobed
  now = 5100;
  check("commit without lane 0", dn_m_axil_write(now, 0x010, 1, 0xE), 0);
  check("no commit without lane 0", reg_read(0x014, NULL) & 3, 0);
  check("shadow open without lane 0", reg_write(0x040, NRB), 0);
  check("clear without lane 0", dn_m_axil_write(now, 0x028, 1, 0xE), 0);
  check("counters kept without lane 0", dn_m_counter(13, &known), 1);
  check("clear with lane 0", dn_m_axil_write(now, 0x028, 1, 0x1), 0);
  check("commit with lane 0 only", dn_m_axil_write(now, 0x010, 1, 0x1), 0);
  now = 5101;
  check("counters kept in the cycle after the clear", reg_read(0x0B4, &known), 1);
  now = 5102;
  check("counters cleared with lane 0", reg_read(0x0B4, &known), 0);
  check("commit started by lane 0", reg_read(0x014, NULL) & 3, 1);
  now = 5100 + VAL + 1;
  boundary(9);
  now += 3;
  check("lane 0 commit applied", reg_read(0x0B4, &known), 1);

  // Rejection unlocks the shadow copy in its result cycle
  reg_write(0x040, 0);
  now = 6000;
  reg_write(0x010, 1);
  now = 6000 + VAL;
  check("write in reject cycle", reg_write(0x040, NRB), 0);
  now = 6000 + VAL + 1;
  check("write after reject", reg_write(0x040, NRB), 0);
  check("read data", dn_m_axil_read(now, 0x040, &data, &known), 0);
}

// Interrupt status around the event cycles of sources 0, 1 and 6

static int status_bit(int bit) {
  int known;
  int value = reg_read(0x020, &known);

  check("status bit decided", known >> bit & 1, 1);
  return value >> bit & 1;
}

static void commit_table(void) {
  check("irq commit", reg_write(0x010, 1), 0);
}

static void test_irq_cycles(void) {
  long long t;

  printf("interrupt cycles\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  now = 100;
  shadow_config(0, 1, 0, 0, 2, 5000, 0xFF);

  // Commit applied: event in b + 1, read 1 from b + 2
  commit_table();
  now = 1000;
  boundary(5);
  check("applied in b", status_bit(0), 0);
  now = 1001;
  check("applied in b + 1", status_bit(0), 0);
  now = 1002;
  check("applied in b + 2", status_bit(0), 1);

  // A clear in b + 1 meets the event and the set wins
  reg_write(0x020, 1);
  now = 1100;
  commit_table();
  now = 2000;
  boundary(6);
  now = 2001;
  reg_write(0x020, 1);
  now = 2002;
  check("applied, clear in b + 1", status_bit(0), 1);

  // A clear in b + 2 clears it, and one in b comes before the set
  reg_write(0x020, 1);
  now = 2100;
  commit_table();
  now = 3000;
  boundary(7);
  now = 3002;
  check("applied before the clear in b + 2", status_bit(0), 1);
  reg_write(0x020, 1);
  now = 3003;
  check("applied, clear in b + 2", status_bit(0), 0);
  now = 3100;
  commit_table();
  now = 4000;
  reg_write(0x020, 1);
  boundary(8);
  now = 4002;
  check("applied, clear in b", status_bit(0), 1);

  // Commit rejected: event in t + V
  reg_write(0x040, 0);
  now = 5000;
  t = now;
  commit_table();
  now = t + VAL;
  check("rejected in t + V", status_bit(1), 0);
  reg_write(0x020, 2);
  now = t + VAL + 1;
  check("rejected, clear in t + V", status_bit(1), 1);
  now = 6000;
  t = now;
  commit_table();
  now = t + VAL + 1;
  check("rejected in t + V + 1", status_bit(1), 1);
  reg_write(0x020, 2);
  now = t + VAL + 2;
  check("rejected, clear in t + V + 1", status_bit(1), 0);

  // Shadow write refused in w: event in w + 1
  reg_write(0x040, NRB);
  now = 7000;
  commit_table();
  now = 7010;
  check("refused write", reg_write(0x044, 100), 2);
  now = 7011;
  check("refused in w + 1", status_bit(6), 0);
  reg_write(0x020, 0x40);
  now = 7012;
  check("refused, clear in w + 1", status_bit(6), 1);
  reg_write(0x020, 0x40);
  now = 7020;
  check("refused write again", reg_write(0x044, 100), 2);
  now = 7022;
  reg_write(0x020, 0x40);
  now = 7023;
  check("refused, clear in w + 2", status_bit(6), 0);
  check("interrupt model errors", dn_m_errors(), 0);
}

// Shadow and COMMIT writes around cycle t + V

static int locked_count(void) {
  int known;
  int value = reg_read(0x080 + 4 * 12, &known);

  check("counter 12 decided", known, -1);
  return value;
}

static void test_commit_edge(void) {
  char label[80];
  long long t;
  long long b;
  int locked;
  int known;

  printf("commit edge\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  now = 100;
  reg_write(0x044, BUDGET);
  shadow_config(0, 1, 0, 0, 2, 5000, 0xFF);
  reg_write(0x040, 0);

  // Rejected commit: a shadow write is refused in t + V - 1 and accepted from t + V
  for (int offset = -1; offset <= 1; offset++) {
    reg_write(0x020, 0x1FF);
    t = ++now;
    check("rejected commit", reg_write(0x010, 1), 0);
    locked = locked_count();
    now = t + VAL + offset;
    snprintf(label, sizeof(label), "shadow write at t + V %+d", offset);
    check(label, reg_write(0x048, 100 + offset), offset < 0 ? 2 : 0);
    check("COMMIT_STATUS state", reg_read(0x014, NULL) & 3, offset < 0);
    now += 2;
    check("interrupt 6", status_bit(6), offset < 0);
    now += 1;
    check("refusal counted", locked_count(), locked + (offset < 0));
    check("SH_DET_FLOOR", reg_read(0x048, NULL), offset < 0 ? 16 : 100 + offset);
    reg_write(0x048, 16);
    now = t + VAL + 10;
  }
  check("rejections", reg_read(0x080 + 4 * 14, &known), 3);

  // COMMIT in t + V - 1 is refused uncounted, in t + V it starts a new commit
  reg_write(0x020, 0x1FF);
  t = ++now;
  reg_write(0x010, 1);
  locked = locked_count();
  now = t + VAL - 1;
  check("commit in t + V - 1", reg_write(0x010, 1), 2);
  now = t + VAL;
  check("result before the new commit", reg_read(0x014, NULL), 1 << 4 | 1 << 16);
  check("commit in t + V", reg_write(0x010, 1), 0);
  now = t + VAL + 1;
  check("new commit validating", reg_read(0x014, NULL), 1 | 1 << 4 | 1 << 16);
  check("shadow write in t + V + 1 of the new commit", reg_write(0x048, 16), 2);
  now = t + VAL + 4;
  check("commit refusals not counted", locked_count(), locked + 1);
  check("rejections with the new commit", reg_read(0x080 + 4 * 14, &known), 4);
  now = t + 2 * VAL;
  check("new commit rejected", reg_read(0x014, NULL), 1 << 4 | 1 << 16);
  now = t + 2 * VAL + 1;
  check("commit in t + V + 1", reg_write(0x010, 1), 0);
  now = t + 2 * VAL + 2;
  check("rejections after the new commit", reg_read(0x080 + 4 * 14, &known), 5);
  now = t + 3 * VAL + 10;

  // Clean commit: locked through the boundary cycle that applies it
  reg_write(0x040, NRB);
  t = ++now;
  reg_write(0x010, 1);
  locked = locked_count();
  for (int offset = -1; offset <= 1; offset++) {
    now = t + VAL + offset;
    snprintf(label, sizeof(label), "pending shadow write at t + V %+d", offset);
    check(label, reg_write(0x048, 100), 2);
    if (offset == 0) {
      check("commit while pending", reg_write(0x010, 1), 2);
    }
  }
  b = t + VAL + 5;
  now = b;
  check("pending refusals", locked_count(), locked + 3);
  check("shadow write in the boundary cycle", reg_write(0x048, 100), 2);
  boundary(3);
  now = b + 1;
  check("shadow write after the boundary", reg_write(0x048, 100), 0);
  check("commit after the boundary", reg_write(0x010, 1), 0);
  now = b + 3;
  check("boundary refusals", locked_count(), locked + 4);
  check("applied", reg_read(0x080 + 4 * 13, &known), 1);
  check("edge model errors", dn_m_errors(), 0);
}

// Counters 12 to 15 around their event cycles

static void expect_count(const char *name, int index, long long cycle, int value) {
  char label[96];
  int known;

  now = cycle;
  snprintf(label, sizeof(label), "%s, counter %d in cycle %lld", name, index, cycle);
  check(label, reg_read(0x080 + 4 * index, &known), value);
  snprintf(label, sizeof(label), "%s, counter %d decided in cycle %lld", name, index, cycle);
  check(label, known, -1);
}

// Read a counter in cycles e to e + 3 of an event that raises it by one
static void expect_event(const char *name, int index, long long event, int before) {
  for (int offset = 0; offset < 4; offset++) {
    expect_count(name, index, event + offset, before + (offset >= 2));
  }
}

static void test_counter_cycles(void) {
  long long t;
  long long w;
  int known;

  printf("counter read cycles\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  dn_m_set_latency(1000);

  // Bank expiry of a slot with no allocation, event in b + 1
  now = 1000;
  boundary(5);
  now = 2000;
  boundary(6);
  now = 2900;
  dn_m_settle(now);
  now = 3000;
  boundary(7);
  expect_event("bank expiry", 15, 3001, 0);

  // Shadow write refused in w, event in w + 1
  now = 3100;
  shadow_config(0, 1, 0, 0, 2, 5000, 0xFF);
  now = 3200;
  check("counter commit", reg_write(0x010, 1), 0);
  w = 3300;
  now = w;
  check("counter refused write", reg_write(0x044, 100), 2);
  expect_event("refused write", 12, w + 1, 0);

  // Commit applied at a boundary, event in b + 1
  now = 4000;
  boundary(8);
  expect_event("applied commit", 13, 4001, 0);

  // Commit rejected, event in t + V
  now = 4100;
  reg_write(0x040, 0);
  t = 4200;
  now = t;
  check("counter rejected commit", reg_write(0x010, 1), 0);
  expect_event("rejected commit", 14, t + VAL, 0);

  // A clear in the event cycle of counter 12 keeps the event
  t = 5000;
  now = t;
  check("commit before the clears", reg_write(0x010, 1), 0);
  w = 5100;
  now = w;
  check("refused write before a clear", reg_write(0x044, 100), 2);
  now = w + 1;
  check("clear in the event cycle", reg_write(0x028, 1), 0);
  expect_count("read after a clear in e", 12, w + 2, 1);
  expect_count("read after a clear in e", 13, w + 2, 1);
  expect_count("clear in e", 12, w + 3, 1);
  expect_count("clear in e", 13, w + 3, 0);
  expect_count("clear in e", 14, w + 3, 0);

  // A clear in the cycle after the event of counter 14 drops it, and data path counters are open
  // in the cycle after a clear
  now = t + VAL + 1;
  dn_m_settle(now);
  check("clear after the event cycle", reg_write(0x028, 1), 0);
  expect_count("read after a clear in e + 1", 14, t + VAL + 2, 1);
  reg_read(0x080, &known);
  check("output counter open after a clear", known, 0);
  expect_count("clear in e + 1", 14, t + VAL + 3, 0);
  expect_count("clear in e + 1", 12, t + VAL + 3, 0);
  expect_count("output counter after a clear", 0, t + VAL + 3, 0);
  check("counter cycle model errors", dn_m_errors(), 0);
}

// Data path

static void pack_beat(int *tdata, const int32_t *values, int count) {
  memset(tdata, 0, 16 * sizeof(int));
  for (int lane = 0; lane < count && lane < 16; lane++) {
    tdata[lane] = (int)(((uint32_t)values[2 * lane] & 0xFFFF) |
                        ((uint32_t)values[2 * lane + 1] << 16));
  }
}

// Estimate of one granule for NANT x NLAYER, 16 entries in one beat
static void make_estimate(int32_t *h, int seed) {
  for (int e = 0; e < NANT * NLAYER; e++) {
    h[2 * e] = (int32_t)((e * 977 + seed * 313) % 4001) - 2000;
    h[2 * e + 1] = (int32_t)((e * 541 + seed * 719) % 3001) - 1500;
  }
}

static void send_granule(int slot, int epoch, int alloc, int index, int seed) {
  int32_t h[2 * NANT * NLAYER];
  int tdata[16];

  make_estimate(h, seed);
  pack_beat(tdata, h, 16);
  check("estimate accepted", dn_m_est_beat(now, tdata, 1, slot | epoch << 8 | alloc << 12 |
                                                             index << 16),
        0);
  now++;
}

static void make_sample(int32_t *y, int re) {
  for (int k = 0; k < NANT; k++) {
    y[2 * k] = (int32_t)((re * 37 + k * 1013) % 6001) - 3000;
    y[2 * k + 1] = (int32_t)((re * 53 + k * 331) % 5001) - 2500;
  }
}

static void send_symbol(int slot, int sym, int epoch) {
  int32_t y[2 * NANT];
  int tdata[16];

  for (int re = 0; re < NRB * 12; re++) {
    make_sample(y, re);
    pack_beat(tdata, y, NANT);
    dn_m_smp_beat(now, tdata, re == NRB * 12 - 1, slot | sym << 8 | epoch << 12);
    now++;
  }
}

// REs first to first + count - 1 of a symbol
static void send_symbol_part(int slot, int sym, int epoch, int first, int count) {
  int32_t y[2 * NANT];
  int tdata[16];

  for (int re = first; re < first + count; re++) {
    make_sample(y, re);
    pack_beat(tdata, y, NANT);
    dn_m_smp_beat(now, tdata, re == NRB * 12 - 1, slot | sym << 8 | epoch << 12);
    now++;
  }
}

typedef struct {
  int alloc;
  int layers;
  int noise;
  int mask;
  int seed;
  int missing;
} expect_t;

// Check the output of one symbol: allocation 0 on PRBs 0-1 (two granules) and 1 on PRBs 4-5
static void check_symbol(const char *name, int slot, int sym, int epoch, const expect_t *gran,
                         int flags_all) {
  int tdata[8], tuser[5], known[5], tlast;
  int32_t h[512];
  char label[96];

  for (int re = 0; re < NRB * 12; re++) {
    int prb = re / 12;
    int pos = prb < 2 ? prb : 2;
    const expect_t *g = &gran[pos];
    int32_t y[64] = {0};
    int32_t out[16];
    int status;
    dn_granule_t w;
    uint32_t user4;
    int flags = flags_all;

    if (!(prb < 2 || (prb >= 4 && prb < 6))) {
      continue;
    }
    status = dn_m_out_next(now, tdata, &tlast, tuser, known);
    snprintf(label, sizeof(label), "%s RE %d status", name, re);
    check(label, status, DN_M_OUT_EXACT);

    // Expected from the arithmetic directly
    memset(h, 0, sizeof(h));
    make_estimate(h, g->seed);
    make_sample(y, re);
    dn_granule(NANT, NLAYER, g->layers, (uint32_t)g->mask, (uint32_t)g->noise, 16, h, &w);
    dn_equalize(NANT, g->layers, &w.w[0][0][0], w.wexp, 12, y, out);
    if (w.flags & DN_GFLAG_NEAR_SINGULAR) {
      flags |= 1;
    }
    if (g->missing) {
      flags |= 2;
    }
    if (flags & 0x1E) {
      memset(out, 0, sizeof(out));
      memset(w.sinr, 0, sizeof(w.sinr));
    }

    snprintf(label, sizeof(label), "%s RE %d layer 0", name, re);
    check(label, tdata[0], (int)(((uint32_t)out[0] & 0xFFFF) | ((uint32_t)out[1] << 16)));
    snprintf(label, sizeof(label), "%s RE %d layer 1", name, re);
    check(label, tdata[1], (int)(((uint32_t)out[2] & 0xFFFF) | ((uint32_t)out[3] << 16)));
    snprintf(label, sizeof(label), "%s RE %d sinr", name, re);
    check(label, tuser[0], (int)(w.sinr[0] | w.sinr[1] << 16));
    user4 = (uint32_t)epoch | (uint32_t)flags << 4 | (uint32_t)g->alloc << 12 |
            (uint32_t)sym << 16 | (uint32_t)slot << 20 | (uint32_t)g->layers << 28;
    snprintf(label, sizeof(label), "%s RE %d user", name, re);
    check(label, tuser[4], (int)user4);
    snprintf(label, sizeof(label), "%s RE %d last", name, re);
    check(label, tlast, re == 23 || re == 71);
    now++;
  }
}

static void configure_slot_table(void) {
  reg_write(0x044, BUDGET);
  shadow_config(0, 1, 0, 0, 2, 5000, 0xFF);
  shadow_config(1, 2, 1, 4, 2, 3000, 0x0F);
  reg_write(0x010, 1);
}

// Send the three granules of the configure_slot_table table, with seeds 1 to 3 as in normal[]
static void send_table_granules(int slot, int epoch) {
  send_granule(slot, epoch, 0, 0, 1);
  send_granule(slot, epoch, 0, 1, 2);
  send_granule(slot, epoch, 1, 0, 3);
}

static void test_datapath(void) {
  const expect_t normal[3] = {
      {0, 1, 5000, 0xFF, 1, 0}, {0, 1, 5000, 0xFF, 2, 0}, {1, 2, 3000, 0x0F, 3, 0}};
  expect_t missing[3];
  int tdata[8], tuser[5], known[5], tlast;
  int value;

  printf("data path\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();
  now = 200 + VAL;
  boundary(5);
  check("epoch 1", dn_m_active_epoch(201 + VAL), 1);

  // Estimates then samples, every granule present
  now = 300 + VAL;
  send_table_granules(5, 1);
  send_symbol(5, 3, 1);
  check_symbol("normal", 5, 3, 1, normal, 0);
  check("nothing left", dn_m_out_pending(), 0);

  // Samples of an unknown slot, every RE with the active epoch and no allocation, and of
  // another epoch
  send_symbol(9, 4, 1);
  for (int re = 0; re < NRB * 12; re++) {
    int status = dn_m_out_next(now++, tdata, &tlast, tuser, known);
    check("unknown status", status, DN_M_OUT_EXACT);
    check("unknown user", tuser[4], 1 | 0x10 << 4 | 4 << 16 | 9 << 20);
    check("unknown user known", known[4] & known[0] & known[3], -1);
    check("unknown data", tdata[0] | tdata[1] | tdata[7] | tuser[0] | tuser[3], 0);
    check("unknown tlast", tlast, re == NRB * 12 - 1);
  }
  send_symbol(5, 4, 0);
  for (int re = 0; re < 48; re++) {
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
    check("mismatch flags", (tuser[4] >> 4) & 0xFF, 0x04);
    check("mismatch data", tdata[0], 0);
  }

  // Counters once the traffic has drained
  dn_m_settle(now);
  check("RE out", dn_m_counter(0, &value), 48 + 300 + 48);
  check("RE out known", value, -1);
  check("equalized", dn_m_counter(16, &value), 48);
  check("uncovered", dn_m_counter(1, &value), 2 * 252);
  check("unknown", dn_m_counter(4, &value), 300);
  check("epoch", dn_m_counter(3, &value), 48);
  check("granules accepted", dn_m_counter(6, &value), 3);

  // Skipped granule is missing; next slot's estimate before its boundary must wait
  now = 20000;
  boundary(6);
  now = 20100;
  send_granule(6, 1, 0, 0, 4);
  {
    int32_t h[32] = {0};
    int beat[16];
    pack_beat(beat, h, 16);
    check("early estimate", dn_m_est_beat(now++, beat, 1, 7 | 1 << 8), DN_M_EARLY);
  }
  send_granule(6, 1, 1, 0, 5);
  send_symbol(6, 2, 1);
  memcpy(missing, normal, sizeof(missing));
  missing[0].seed = 4;
  missing[1].missing = 1;
  missing[2].seed = 5;
  check_symbol("missing", 6, 2, 1, missing, 0);
  dn_m_settle(now);
  check("granule missing", dn_m_counter(9, &value), 1);
  check("model errors", dn_m_errors(), 1);

  // No estimates: the lead rule closes the intake and the REs are missing, not late
  now = 40000;
  boundary(7);
  now = 40100;
  send_symbol(7, 1, 1);
  now = 40100 + BUDGET;
  memcpy(missing, normal, sizeof(missing));
  missing[0].missing = missing[1].missing = missing[2].missing = 1;
  check_symbol("lead close", 7, 1, 1, missing, 0);

  // With no intake lead the weights come too late
  now = 60000;
  reg_write(0x030, 0);
  boundary(8);
  now = 60100;
  send_symbol(8, 1, 1);
  now = 60100 + BUDGET + 10;
  check_symbol("late", 8, 1, 1, normal, 0x08);
  dn_m_settle(now);
  check("late counted", dn_m_counter(2, &value), 48);
  check("late irq", dn_m_irq_status(&value) & 0x04, 0x04);
}

// Data path counters around the event cycles the ports fix

static void test_data_counter_cycles(void) {
  int tdata[8], tuser[5], known[5], tlast;
  long long e;
  long long c;
  long long w;

  printf("data path counter read cycles\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();
  now = 200 + VAL;
  boundary(5);
  now = 300 + VAL;
  send_table_granules(5, 1);

  // Counter 1 in cycle c + 4 of the last beat of an uncovered RE, RE 24 after the 24 REs of
  // allocation 0 have left
  now = 1000 + VAL;
  send_symbol_part(5, 2, 1, 0, 24);
  for (int re = 0; re < 24; re++) {
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
  }
  c = now;
  send_symbol_part(5, 2, 1, 24, 1);
  dn_m_settle(now);
  for (int offset = 0; offset < 8; offset++) {
    expect_count("uncovered RE", 1, c + offset, offset >= 6);
  }

  // Output counter 0 in the handshake cycle e of the last RE of allocation 1
  now = 1100 + VAL;
  send_symbol_part(5, 2, 1, 25, NRB * 12 - 25);
  for (int re = 48; re < 71; re++) {
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
  }
  now += 4;
  e = now;
  check("last RE out", dn_m_out_next(now, tdata, &tlast, tuser, known), DN_M_OUT_EXACT);
  dn_m_settle(now);
  expect_event("output RE", 0, e, 47);
  expect_count("equalized REs", 16, e + 4, 48);

  // A clear in cycle w drops an output event of cycle w - 1
  now = 2000 + VAL;
  send_symbol_part(5, 3, 1, 0, 1);
  w = 2100 + VAL;
  now = w - 1;
  check("RE out ahead of a clear", dn_m_out_next(now, tdata, &tlast, tuser, known),
        DN_M_OUT_EXACT);
  now = w;
  check("clear after an output event", reg_write(0x028, 1), 0);
  now += 10;
  dn_m_settle(now);
  expect_count("output REs after a clear", 0, now, 0);
  expect_count("uncovered REs after a clear", 1, now, 0);
  check("data counter cycle model errors", dn_m_errors(), 0);
}

// A late estimate tlast at 8 antennas and 4 layers, two beats a granule. The second beat breaks the
// framing, so counter 8 and interrupt 4 have their event two cycles after it.
static void test_frame_cycles(void) {
  int tdata[16] = {0};
  long long broken;
  int known;

  printf("estimate framing cycles\n");
  dn_m_init(8, 4, NRB);
  dn_m_set_latency(1000);
  now = 100;
  boundary(5);
  now = 200;
  dn_m_est_beat(now++, tdata, 0, 5);
  broken = now;
  dn_m_est_beat(now++, tdata, 0, 5);
  dn_m_est_beat(now, tdata, 1, 5);
  dn_m_settle(now);
  for (int offset = 2; offset < 6; offset++) {
    expect_count("late tlast", 8, broken + offset, offset >= 4);
    check("late tlast interrupt", reg_read(0x020, &known) >> 4 & 1, offset >= 3);
    check("late tlast interrupt decided", known >> 4 & 1, 1);
  }
  check("framing model errors", dn_m_errors(), 0);
}

// Unknown slot tags at a boundary and past the carrier, and interrupt 7 at the output handshake

static void send_unknown(int slot, int sym, int count) {
  int32_t y[2 * NANT];
  int tdata[16];

  for (int re = 0; re < count; re++) {
    make_sample(y, re);
    pack_beat(tdata, y, NANT);
    dn_m_smp_beat(now, tdata, re == count - 1, slot | sym << 8 | 3 << 12);
    now++;
  }
}

static void send_unknown_re(int slot, int sym, int re, int tlast) {
  int32_t y[2 * NANT];
  int tdata[16];

  make_sample(y, re);
  pack_beat(tdata, y, NANT);
  dn_m_smp_beat(now, tdata, tlast, slot | sym << 8 | 3 << 12);
  now++;
}

static void expect_unknown(const char *name, int slot, int sym, int epoch, int tlast_want) {
  int tdata[8], tuser[5], known[5], tlast;
  char label[96];

  snprintf(label, sizeof(label), "%s status", name);
  check(label, dn_m_out_next(now, tdata, &tlast, tuser, known), DN_M_OUT_EXACT);
  snprintf(label, sizeof(label), "%s user", name);
  check(label, tuser[4], epoch | 0x10 << 4 | sym << 16 | slot << 20);
  snprintf(label, sizeof(label), "%s known", name);
  check(label, known[4] & known[0], -1);
  snprintf(label, sizeof(label), "%s tlast", name);
  check(label, tlast, tlast_want);
}

static void test_unknown(void) {
  int value;

  printf("unknown slot tags\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  now = 100;
  configure_slot_table();

  // The last RE before the boundary has epoch 0, the one in the boundary cycle epoch 1. The strobe
  // comes ahead of a sample beat in its cycle.
  now = 999;
  send_unknown_re(40, 2, 0, 0);
  boundary(5);
  send_unknown_re(40, 2, 1, 1);
  now = 1010;
  expect_unknown("before the boundary", 40, 2, 0, 0);
  now++;
  expect_unknown("in the boundary cycle", 40, 2, 1, 1);

  // A symbol longer than the carrier leaves whole
  now = 2000;
  send_unknown(41, 3, NRB * 12 + 5);
  for (int re = 0; re < NRB * 12 + 5; re++) {
    now++;
    expect_unknown("past the carrier", 41, 3, 1, re == NRB * 12 + 4);
  }
  dn_m_settle(now);
  check("unknown counted", dn_m_counter(4, &value), 2 + NRB * 12 + 5);
  check("uncovered not counted", dn_m_counter(1, &value), 0);

  // Interrupt 7: set in the handshake cycle, so a clear there leaves it set
  reg_write(0x020, 0x80);
  now += 10;
  send_unknown(42, 4, 1);
  now += 10;
  reg_write(0x020, 0x80);
  expect_unknown("cleared in its handshake", 42, 4, 1, 1);
  now++;
  dn_m_settle(now);
  check("unknown, clear in the handshake", status_bit(7), 1);
  reg_write(0x020, 0x80);
  now += 10;
  send_unknown(42, 5, 1);
  now += 10;
  expect_unknown("cleared after its handshake", 42, 5, 1, 1);
  now++;
  reg_write(0x020, 0x80);
  now++;
  dn_m_settle(now);
  check("unknown, clear after the handshake", status_bit(7), 0);
  check("unknown model errors", dn_m_errors(), 0);
}

// Counter 15 at the boundary of slot s + 2

static void expect_expired(const char *name, int count, int decided) {
  char label[80];
  int known;

  // The expiry is counted from the third cycle after the boundary
  now += 3;
  dn_m_settle(now);
  snprintf(label, sizeof(label), "%s", name);
  if (decided) {
    check(label, dn_m_counter(15, &known), count);
  } else {
    dn_m_counter(15, &known);
  }
  snprintf(label, sizeof(label), "%s decided", name);
  check(label, known, decided ? -1 : 0);
}

// A fresh model with the slot table committed and slot 5 begun
static void restart_table_slot(void) {
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();
  now = 1000;
  boundary(5);
  now = 1100;
}

static void test_expiry(void) {
  const expect_t normal[3] = {
      {0, 1, 5000, 0xFF, 1, 0}, {0, 1, 5000, 0xFF, 2, 0}, {1, 2, 3000, 0x0F, 3, 0}};
  expect_t missing[3];
  int known;

  printf("bank expiry\n");

  // Slots of the reset table have no allocation and close their intake at once
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_build(4, 4, 16, 8);
  dn_m_set_latency(1000);
  now = 1000;
  boundary(5);
  now = 2000;
  boundary(6);
  now = 3000;
  boundary(7);
  expect_expired("slot with no allocation", 1, 1);

  // Slots that an abort ends hold no bank, a slot begun after it does
  now = 3500;
  check("expiry abort", reg_write(0x02C, 1), 0);
  now = 4000;
  boundary(8);
  now = 5000;
  boundary(9);
  expect_expired("aborted slots", 1, 1);
  now = 6000;
  boundary(10);
  expect_expired("slot begun after the abort", 2, 1);

  // A bank with granules, then an empty bank that a granule of the next slot takes for its slot
  restart_table_slot();
  send_table_granules(5, 1);
  now = 10000;
  boundary(6);
  now = 20000;
  boundary(7);
  expect_expired("bank with granules", 1, 1);
  now = 20100;
  send_granule(7, 1, 0, 0, 4);
  now = 30000;
  boundary(8);
  expect_expired("empty bank of a slot closed by the next one", 2, 1);

  // A bank taken at granule 2, which ends the block, while the intake stays open, then an intake
  // that stays open with no granule
  now = 40000;
  boundary(9);
  expect_expired("bank of an open intake", 3, 1);
  now = 50000;
  boundary(10);
  expect_expired("open intake with no granule", 3, 1);

  // With no intake lead the REs leave late and never take the empty bank
  now = 50010;
  reg_write(0x030, 0);
  now = 60000;
  boundary(11);
  now = 60100;
  send_symbol(11, 1, 1);
  now = 60100 + BUDGET + 10;
  check_symbol("late before an empty bank", 11, 1, 1, normal, 0x08);
  now = 70000;
  boundary(12);
  now = 80000;
  boundary(13);
  expect_expired("empty bank after late REs", 4, 1);

  // The three granules of the table form one inverter block. Granule 0 alone leaves the block
  // waiting for the close that boundary 7 makes, so slot 5 holds no bank there. Granule 2 ends
  // the block and takes the bank well before boundary 9.
  restart_table_slot();
  send_granule(5, 1, 0, 0, 1);
  now = 4000;
  boundary(7);
  dn_m_settle(now);
  check("granule 0 of slot 5 accepted", dn_m_counter(6, &known), 1);
  expect_expired("open intake with its block waiting", 0, 1);
  now = 4100;
  send_granule(7, 1, 0, 0, 1);
  send_granule(7, 1, 1, 0, 3);
  now = 8000;
  boundary(9);
  dn_m_settle(now);
  check("granules 0 and 2 of slot 7 accepted", dn_m_counter(6, &known), 3);
  expect_expired("open intake with its block closed", 1, 1);

  // REs that leave with EST_MISSING may have taken the empty bank
  restart_table_slot();
  send_symbol(5, 1, 1);
  now = 1100 + BUDGET - 100;
  memcpy(missing, normal, sizeof(missing));
  missing[0].missing = missing[1].missing = missing[2].missing = 1;
  check_symbol("lead close", 5, 1, 1, missing, 0);
  now = 20000;
  boundary(6);
  now = 30000;
  boundary(7);
  expect_expired("empty bank after missing REs", 0, 1);

  // A bank that its REs took is not counted when it expires
  restart_table_slot();
  send_table_granules(5, 1);
  send_symbol(5, 1, 1);
  check_symbol("equalized", 5, 1, 1, normal, 0);
  now = 20000;
  boundary(6);
  now = 30000;
  boundary(7);
  expect_expired("bank used by its REs", 0, 1);

  // REs of another source epoch never take the bank, so it is counted. The first granule of slot 7
  // closes the intake of slot 6, whose empty bank expires at boundary 8.
  now = 30100;
  send_table_granules(7, 1);
  send_symbol(7, 1, 0);
  for (int re = 0; re < 48; re++) {
    int tdata[8], tuser[5], known[5], tlast;
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
    check("other epoch before the expiry", (tuser[4] >> 4) & 0xFF, 0x04);
  }
  now = 40000;
  boundary(8);
  now = 50000;
  boundary(9);
  expect_expired("bank of a slot with REs of another epoch", 2, 1);
  check("expiry model errors", dn_m_errors(), 0);
}

// Slot 5 with a ready bank and one symbol in the block when boundary 7 expires the bank. The REs
// then leave resolved with LATE from late_from on, or aborted after the expiry.
static void expiry_in_block(const char *name, int epoch, int late_from, int aborted, int count,
                            int decided) {
  char label[96];
  int known;

  restart_table_slot();
  send_table_granules(5, 1);
  send_symbol(5, 1, epoch);
  now = 10000;
  boundary(6);
  now = 20000;
  boundary(7);
  dn_m_settle(now);
  dn_m_counter(15, &known);
  snprintf(label, sizeof(label), "%s, open while the REs are in the block", name);
  check(label, known, 0);
  if (aborted) {
    now = 20005;
    check("abort after the expiry", reg_write(0x02C, 1), 0);
  }

  now = 20010;
  for (int re = 0; re < 48; re++) {
    int tdata[8], tuser[5], mask[5], tlast;
    int status = dn_m_out_next(now++, tdata, &tlast, tuser, mask);
    int want = aborted ? 0x20 : epoch != 1 ? 0x04 : re < late_from ? 0 : 0x08;
    if (status == DN_M_OUT_EITHER) {
      status = dn_m_out_resolve(want, tdata, &tlast, tuser, mask);
    }
    snprintf(label, sizeof(label), "%s, RE %d", name, re);
    check(label, status, DN_M_OUT_EXACT);
    check(label, tuser[4] >> 4 & 0xFE, want);
  }
  expect_expired(name, count, decided);
  snprintf(label, sizeof(label), "%s, model errors", name);
  check(label, dn_m_errors(), 0);
}

static void test_expiry_in_block(void) {
  printf("bank expiry with REs in the block\n");

  // The first RE that leaves normally had taken the bank before the expiry
  expiry_in_block("REs that leave late", 1, 0, 0, 1, 1);
  expiry_in_block("REs that leave late after equalized ones", 1, 10, 0, 0, 1);
  expiry_in_block("REs that leave normally", 1, 48, 0, 0, 1);

  // REs of another source epoch never wait for the bank, so the expiry is counted at once
  expiry_in_block("REs of another epoch", 0, 0, 0, 1, 1);

  // An aborted RE leaves zeroed whether or not it had started with the bank
  expiry_in_block("REs aborted after the expiry", 1, 0, 1, 0, 0);
}

// Abort in cycle 20000 + offset around the boundary in cycle 20000 that expires the ready bank of
// slot 5, with or without a symbol of slot 5 in the block
static void expiry_abort(const char *name, int offset, int with_res, int count, int decided) {
  restart_table_slot();
  send_table_granules(5, 1);
  if (with_res) {
    send_symbol(5, 1, 1);
  }
  now = 10000;
  boundary(6);
  now = 20000 + offset;
  if (offset < 0) {
    check(name, reg_write(0x02C, 1), 0);
  }
  now = 20000;
  if (offset == 0) {
    check(name, reg_write(0x02C, 1), 0);
  }
  boundary(7);
  if (offset > 0) {
    now = 20000 + offset;
    check(name, reg_write(0x02C, 1), 0);
  }

  // The REs in the block leave aborted
  now = 20010;
  for (int re = 0; re < 48 && with_res; re++) {
    int tdata[8], tuser[5], mask[5], tlast;
    if (dn_m_out_next(now++, tdata, &tlast, tuser, mask) == DN_M_OUT_EITHER) {
      dn_m_out_resolve(0x20, tdata, &tlast, tuser, mask);
    }
    check(name, tuser[4] >> 4 & 0xFF, 0x20);
  }

  // Event in b + 1, shown from b + 3
  if (!with_res) {
    dn_m_settle(20000 + offset);
    expect_count(name, 15, 20002, 0);
    expect_count(name, 15, 20003, count);
    now = 20010;
  }
  expect_expired(name, count, decided);
}

static void test_expiry_abort(void) {
  printf("abort at the expiry\n");
  expiry_abort("abort in the boundary cycle", 0, 0, 1, 1);
  expiry_abort("abort in the cycle after the boundary", 1, 0, 1, 1);

  // An abort before the boundary frees the bank uncounted
  expiry_abort("abort in the cycle before the boundary", -1, 0, 0, 1);

  // With REs of the slot in the block the abort zeroes them, so the ports do not show whether one
  // had taken the bank
  expiry_abort("abort in the boundary cycle with REs in the block", 0, 1, 0, 0);
  check("expiry abort model errors", dn_m_errors(), 0);
}

// Skipped slot numbers: a slot expires at the first boundary whose number passes its own by 2

static void test_slot_skip(void) {
  const expect_t normal[3] = {
      {0, 1, 5000, 0xFF, 1, 0}, {0, 1, 5000, 0xFF, 2, 0}, {1, 2, 3000, 0x0F, 3, 0}};
  int value;

  printf("skipped slot numbers\n");
  restart_table_slot();
  send_table_granules(5, 1);
  send_symbol(5, 1, 1);
  check_symbol("before the skip", 5, 1, 1, normal, 0);

  // Slot 6 gets no estimates, and boundary 8 closes its intake while it becomes previous
  now = 10000;
  boundary(6);
  now = 20000;
  boundary(8);
  dn_m_settle(now);
  check("skip closes the previous intake", dn_m_counter(9, &value), 3);
  expect_expired("skip with no bank to free", 0, 1);

  // Slot 6 is still known, but holds no bank, so its REs leave late
  now = 20100;
  send_symbol(6, 1, 1);
  now = 20100 + BUDGET + 10;
  check_symbol("previous slot expired by the skip", 6, 1, 1, normal, 0x08);

  // A ready bank of slot 8 expires at boundary 11, one boundary after its own
  now += 100;
  send_table_granules(8, 1);
  now = 40000;
  boundary(11);
  expect_expired("bank expired one boundary after its slot", 1, 1);
  now = 40100;
  send_symbol(8, 3, 1);
  now = 40100 + BUDGET + 10;
  check_symbol("REs after the expiry", 8, 3, 1, normal, 0x08);

  // Slot numbers in order again expire nothing at the next boundary
  now = 60000;
  boundary(12);
  expect_expired("in order after the skip", 1, 1);
  dn_m_settle(now);
  check("skip late REs", dn_m_counter(2, &value), 96);

  // REs still in the block when a skip expires their bank leave with their outcome or LATE, and
  // after the first late one every later RE of the slot is late
  now = 60100;
  send_table_granules(12, 1);
  send_symbol(12, 1, 1);
  now = 80000;
  boundary(14);
  now = 80010;
  for (int re = 0; re < 48; re++) {
    int tdata[8], tuser[5], known[5], tlast;
    int status = dn_m_out_next(now++, tdata, &tlast, tuser, known);
    if (re <= 10) {
      check("RE in the block at the expiry", status, DN_M_OUT_EITHER);
      status = dn_m_out_resolve(re == 10 ? 0x08 : 0, tdata, &tlast, tuser, known);
    }
    check("RE in the block at the expiry resolved", status, DN_M_OUT_EXACT);
    check("RE in the block at the expiry flags", tuser[4] >> 4 & 0xFE, re < 10 ? 0 : 0x08);
    if (re >= 10) {
      check("late RE in the block at the expiry data", tdata[0] | tdata[1], 0);
    }
  }
  dn_m_settle(now);
  check("late REs in the block at the expiry", dn_m_counter(2, &value), 96 + 38);
  check("late REs in the block at the expiry decided", value, -1);

  // Seven symbols fill the buffer of 300 REs with the newest of them, so a stall of the sample
  // input after the expiry leaves those REs late whatever the REs ahead of them did
  now = 90000;
  boundary(15);
  now = 90100;
  send_table_granules(15, 1);
  for (int sym = 1; sym <= 7; sym++) {
    send_symbol(15, sym, 1);
  }
  now = 110000;
  boundary(17);
  dn_m_smp_stall(110002);
  now = 110010;
  for (int re = 0; re < 7 * 48; re++) {
    int tdata[8], tuser[5], known[5], tlast;
    int status = dn_m_out_next(now++, tdata, &tlast, tuser, known);
    if (re < 7 * 48 - NRB * 12) {
      check("RE ahead of the stall", status, DN_M_OUT_EITHER);
      status = dn_m_out_resolve(0, tdata, &tlast, tuser, known);
      check("RE ahead of the stall flags", tuser[4] >> 4 & 0xFE, 0);
    } else {
      check("RE in the buffer at the stall", status, DN_M_OUT_EXACT);
      check("RE in the buffer at the stall flags", tuser[4] >> 4 & 0xFF, 0x08);
    }
  }
  dn_m_settle(now);
  check("late REs in the buffer at the expiry", dn_m_counter(2, &value), 96 + 38 + NRB * 12);
  check("skip model errors", dn_m_errors(), 0);
}

// Sample REs whose last beat comes in a boundary cycle, against the contexts after it

static void test_boundary_context(void) {
  const expect_t normal[3] = {
      {0, 1, 5000, 0xFF, 1, 0}, {0, 1, 5000, 0xFF, 2, 0}, {1, 2, 3000, 0x0F, 3, 0}};
  int value;

  printf("sample REs in a boundary cycle\n");
  restart_table_slot();
  send_table_granules(5, 1);

  // Slot 5 as the previous slot, with every RE but the last of its symbol before boundary 7
  now = 10000;
  boundary(6);
  now = 10100;
  send_symbol_part(5, 1, 1, 0, NRB * 12 - 1);
  check_symbol("previous slot before the boundary", 5, 1, 1, normal, 0);
  dn_m_settle(now);
  check("uncovered before the boundary", dn_m_counter(1, &value), NRB * 12 - 1 - 48);

  // The last RE ends in the boundary cycle, when slot 5 has lost its context
  now = 20000;
  boundary(7);
  send_symbol_part(5, 1, 1, NRB * 12 - 1, 1);
  now += 10;
  expect_unknown("slot losing its context", 5, 1, 1, 1);
  now++;
  dn_m_settle(now);
  check("losing slot unknown", dn_m_counter(4, &value), 1);
  check("losing slot not uncovered", dn_m_counter(1, &value), NRB * 12 - 1 - 48);

  // The first RE of slot 8 ends in the boundary that applies a commit, and is equalized with
  // the weights of slot 8 under the new epoch
  now = 20100;
  reg_write(0x010, 1);
  now = 30000;
  boundary(8);
  check("epoch after the commit", dn_m_active_epoch(30001), 2);
  send_symbol(8, 2, 2);
  send_table_granules(8, 2);
  check_symbol("slot starting at the boundary", 8, 2, 2, normal, 0);
  dn_m_settle(now);
  check("starting slot not unknown", dn_m_counter(4, &value), 1);
  check("boundary model errors", dn_m_errors(), 0);
}

// Cycle estimate at the full size, against the worked example of the arithmetic chapter

// ESTIMATE keeps the previous value through t + V - 1 and shows the new one from t + V
static void estimate_case(const char *name, int layers, int budget, int code, int estimate) {
  char label[80];
  int known;
  int previous = reg_read(0x01C, NULL);
  long long start = now;

  reg_write(0x044, budget);
  shadow_config(0, layers, 1, 0, NRB_FULL, 100, -1);
  check(name, reg_write(0x010, 1), 0);
  now = start + VAL - 1;
  snprintf(label, sizeof(label), "%s ESTIMATE in t + V - 1", name);
  check(label, reg_read(0x01C, &known), previous);
  snprintf(label, sizeof(label), "%s ESTIMATE decided in t + V - 1", name);
  check(label, known, -1);
  now = start + VAL;
  snprintf(label, sizeof(label), "%s status", name);
  check(label, (reg_read(0x014, NULL) >> 4) & 0xF, code);
  snprintf(label, sizeof(label), "%s ESTIMATE in t + V", name);
  check(label, reg_read(0x01C, NULL), estimate);
  if (code == 0) {
    boundary(1);
  }
  now += 10;
}

static void test_estimate(void) {
  int known;

  printf("estimate\n");
  dn_m_init(32, 8, 273);
  dn_m_set_build(16, 32, 64, 1);
  now = 100;
  check("ESTIMATE at reset", reg_read(0x01C, NULL), 0);
  estimate_case("8 layers, 2-PRB", 8, 65535, 0, 7506);
  estimate_case("1 layer, 2-PRB", 1, 65535, 0, 5276);
  estimate_case("8 layers one above the budget", 8, 7505, 5, 7506);
  estimate_case("1 layer again", 1, 65535, 0, 5276);
  estimate_case("8 layers at the budget", 8, 7506, 0, 7506);

  // A fault ahead of the budget check leaves the register alone
  reg_write(0x040, 0);
  check("illegal field", reg_write(0x010, 1), 0);
  now += VAL / 2;
  check("ESTIMATE while validating", reg_read(0x01C, &known), 7506);
  check("ESTIMATE decided while validating", known, -1);
  now += VAL / 2;
  check("ESTIMATE kept", reg_read(0x01C, NULL), 7506);
  check("illegal field rejected", (reg_read(0x014, NULL) >> 4) & 0xF, 1);
  now += 10;
  reg_write(0x040, NRB_FULL);
  estimate_case("1 layer after the rejection", 1, 65535, 0, 5276);
  shadow_config(1, 1, 1, 0, 2, 100, -1);
  estimate_case("overlap", 8, 65535, 4, 5276);
  check("model errors", dn_m_errors(), 0);

  // Twelve allocations of 167 granules whose padded size changes seven times. The first
  // granules of block 7 wait for input ring slots that block 3 releases only with the results
  // of its last step, so its front term is Z[3] + 30 q - Y = 2030 + 1080 - 30 = 3080.
  {
    static const int layout[12][5] = {
        {1, 7, 221, 1, 2},   {2, 1, 123, 2, 0},  {4, 2, 167, 25, 1}, {5, 1, 144, 11, 0},
        {7, 3, 108, 2, 0},   {8, 7, 113, 5, 0},  {9, 7, 253, 19, 2}, {10, 3, 223, 12, 1},
        {11, 2, 193, 28, 0}, {12, 3, 125, 19, 0}, {13, 8, 0, 42, 0},  {15, 5, 42, 65, 1}};
    long long start;

    dn_m_init(32, 8, 273);
    dn_m_set_build(16, 32, 64, 1);
    now = 100;
    for (int k = 0; k < 12; k++) {
      shadow_config(layout[k][0], layout[k][1], layout[k][4], layout[k][2], layout[k][3], 100, -1);
    }
    for (int budget = 7108; budget <= 7109; budget++) {
      start = now;
      reg_write(0x044, budget);
      check("ring table commit", reg_write(0x010, 1), 0);
      now = start + VAL;
      check("ring table code", (reg_read(0x014, NULL) >> 4) & 0xF, budget < 7109 ? 5 : 0);
      if (budget < 7109) {
        check("ring table index", (reg_read(0x014, NULL) >> 8) & 0xF, 15);
      }
      check("ring table ESTIMATE", reg_read(0x01C, NULL), 7109);
      now += 10;
    }
    check("ring table model errors", dn_m_errors(), 0);
  }

  // Layout size by hand: 13 granules in one block, q = 6, KG = 2 + 2 + 19 + 3 = 26, f = 10,
  // KF = 64 and alpha = 146, so A = 78, T = 104, D = 104 + 146 + 7 + 3 = 260, F = 390 and
  // E = 390 + 64 = 454
  dn_m_init(8, 4, 25);
  dn_m_set_build(4, 4, 16, 8);
  now = 100;
  reg_write(0x044, 3000);
  shadow_config(0, 2, 1, 0, 25, 100, 0xFF);
  check("layout commit", reg_write(0x010, 1), 0);
  now += VAL;
  check("layout ESTIMATE", reg_read(0x01C, NULL), 454);
  check("layout model errors", dn_m_errors(), 0);

  // The same table with one Gram MAC, two filter MACs and INV_II = 64: q = 24,
  // KG = 2 + 2 + 17 + 3 = 24, a narrow filter of Np = 64 with Lf = 64 + 64 + 88 + 34 + 6 = 256
  // and Ne = 2, so f = max(65, 6, 129, 64, 89) = 129 and KF = 129, and the serial alpha of 492,
  // so A = 312, T = 336, D = 336 + 492 + 63 + 3 = 894, F = 894 + 13 * 129 = 2571 and E = 2700
  dn_m_init(8, 4, 25);
  dn_m_set_build(1, 1, 2, 64);
  now = 100;
  reg_write(0x044, 3000);
  shadow_config(0, 2, 1, 0, 25, 100, 0xFF);
  check("narrow commit", reg_write(0x010, 1), 0);
  now += VAL;
  check("narrow ESTIMATE", reg_read(0x01C, NULL), 2700);
  check("narrow model errors", dn_m_errors(), 0);
}

// Datapath abort

// Check the covered REs of one symbol from the given one on
static void check_aborted(const char *name, int slot, int sym, int first) {
  int tdata[8], tuser[5], known[5], tlast;
  char label[96];

  for (int re = first; re < 48; re++) {
    snprintf(label, sizeof(label), "%s RE %d status", name, re);
    check(label, dn_m_out_next(now++, tdata, &tlast, tuser, known), DN_M_OUT_EXACT);
    snprintf(label, sizeof(label), "%s RE %d", name, re);
    check(label, tdata[0] | tdata[1] | tuser[0], 0);
    check(label, tuser[4] >> 4 & 0xFF, 0x20);
    check(label, tuser[4] >> 16 & 0xFFF, sym | slot << 4);
    check(label, tlast, re == 23 || re == 47);
  }
}

static void test_abort(void) {
  const expect_t normal[3] = {
      {0, 1, 5000, 0xFF, 1, 0}, {0, 1, 5000, 0xFF, 2, 0}, {1, 2, 3000, 0x0F, 3, 0}};
  int tdata[8], tuser[5], known[5], tlast;
  int value;
  int mask;

  printf("abort\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);

  // Abort with no slot begun completes from t + 4 to t + 6
  now = 50;
  check("idle abort", reg_write(0x02C, 1), 0);
  now = 51;
  check("idle abort in progress", reg_read(0x02C, &mask), 1);
  check("idle abort known", mask, -1);
  now = 54;
  reg_read(0x02C, &mask);
  check("idle abort window", mask, (int)0xFFFFFFFEu);
  now = 56;
  check("idle abort done", reg_read(0x02C, &mask), 0);
  check("idle abort decided", mask, -1);
  check("idle abort counted", dn_m_counter(19, &value), 1);
  check("idle abort irq", dn_m_irq_status(&value) & 0x100, 0x100);
  check("idle abort irq known", value & 0x100, 0x100);
  reg_write(0x020, 0x100);
  check("irq 8 cleared", dn_m_irq_status(&value) & 0x100, 0);

  now = 100;
  configure_slot_table();
  now = 500;
  boundary(5);

  // Two symbols wait, then an abort
  now = 600;
  send_table_granules(5, 1);
  send_symbol(5, 3, 1);
  send_symbol(5, 4, 1);
  check("waiting", dn_m_out_pending(), 96);
  now = 1300;
  check("abort read before", reg_read(0x02C, &mask), 0);
  check("abort accepted", reg_write(0x02C, 1), 0);
  now++;
  check("abort in progress", reg_read(0x02C, &mask), 1);
  check("abort in progress known", mask, -1);
  check("abort during abort", reg_write(0x02C, 1), 2);
  check("any write during abort", dn_m_axil_write(now, 0x02C, 0, 0xF), 2);
  check("done undecided", dn_m_counter(19, &value) == 1 && value == 0, 1);

  // The first two REs to leave may be unchanged, the rest are aborted
  for (int re = 0; re < 2; re++) {
    check("grace", dn_m_out_next(now, tdata, &tlast, tuser, known), DN_M_OUT_EITHER);
    check("grace normal", dn_m_out_resolve(0, tdata, &tlast, tuser, known), DN_M_OUT_EXACT);
    check("grace flags", tuser[4] >> 4 & 0xFF, 0);
    now++;
  }
  check_aborted("aborted", 5, 3, 2);
  check_aborted("aborted", 5, 4, 0);
  check("still in progress", reg_read(0x02C, &mask), 1);
  now++;
  check("done two cycles after the last RE", reg_read(0x02C, &mask), 0);
  check("done known", mask, -1);

  // Granules and samples of the aborted slot after completion
  send_granule(5, 1, 1, 0, 3);
  send_symbol(5, 5, 1);
  check_aborted("after", 5, 5, 0);
  dn_m_settle(now);
  check("equalized", dn_m_counter(16, &value), 2);
  check("aborted", dn_m_counter(17, &value), 46 + 48 + 48);
  check("aborted granules", dn_m_counter(18, &value), 1);
  check("aborts done", dn_m_counter(19, &value), 2);
  check("aborts done known", value, -1);
  check("granules accepted", dn_m_counter(6, &value), 3);
  check("irq 8 without irq 4", dn_m_irq_status(&value) & 0x110, 0x100);

  // The next slot runs normally
  now = 20000;
  boundary(6);
  now = 20100;
  send_granule(6, 1, 0, 0, 1);
  send_granule(6, 1, 0, 1, 2);
  send_granule(6, 1, 1, 0, 3);
  send_symbol(6, 2, 1);
  check_symbol("after abort", 6, 2, 1, normal, 0);

  // An abort in a boundary cycle spares the slot that starts there and its granules
  now = 40000;
  check("boundary abort", reg_write(0x02C, 1), 0);
  boundary(7);
  now = 40001;
  send_granule(7, 1, 0, 0, 1);
  dn_m_settle(now);
  check("granule after a boundary abort", dn_m_counter(18, &value), 1);
  now = 40100;
  send_granule(7, 1, 0, 1, 2);
  send_granule(7, 1, 1, 0, 3);
  send_symbol(7, 1, 1);
  check_symbol("boundary abort", 7, 1, 1, normal, 0);
  send_symbol(6, 3, 1);
  check_aborted("previous slot", 6, 3, 0);

  // The intake an abort closes marks no granule missing
  now = 60000;
  boundary(8);
  now = 60100;
  send_granule(8, 1, 0, 0, 1);
  check("partial intake abort", reg_write(0x02C, 1), 0);
  now = 60200;
  dn_m_settle(now);
  check("no granule missing", dn_m_counter(9, &value), 0);
  check("missing known", value, -1);

  // Reset ends an abort
  now = 70000;
  send_symbol(8, 1, 1);
  reg_write(0x02C, 1);
  dn_m_reset();
  check("reset ends abort", reg_read(0x02C, &mask), 0);
  check("reset ends abort known", mask, -1);
  check("model errors", dn_m_errors(), 0);
}

// A lead close at the first waiting RE, with the lead above the budget

static void test_lead(void) {
  int32_t y[2 * NANT];
  int tdata[16], out[8], tuser[5], known[5], tlast;
  char label[64];

  printf("intake lead\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();
  reg_write(0x030, BUDGET + 1000);
  now = 500;
  boundary(5);

  // The symbol starts in cycle 610 and closes the intake in 613. A granule is one beat here, and a
  // full granule store could hold the judgment of the granules that end in 610 and 611 past the
  // close, so they are undecided. One that ends in 612 is judged after the close and dropped.
  now = 610;
  for (int re = 0; re < NRB * 12; re++) {
    if (now >= 610 && now <= 612) {
      int pos = (int)(now - 610);
      send_granule(5, 1, pos / 2, pos % 2, pos + 1);
      now--;
    }
    make_sample(y, re);
    pack_beat(tdata, y, NANT);
    dn_m_smp_beat(now, tdata, re == NRB * 12 - 1, 5 | 1 << 12);
    now++;
  }
  for (int re = 0; re < NRB * 12; re++) {
    int prb = re / 12;
    int status;
    if (!(prb < 2 || (prb >= 4 && prb < 6))) {
      continue;
    }
    status = dn_m_out_next(now, out, &tlast, tuser, known);
    snprintf(label, sizeof(label), "lead close RE %d", re);
    check(label, status, prb < 2 ? DN_M_OUT_AMBIGUOUS : DN_M_OUT_EXACT);
    if (prb >= 4) {
      snprintf(label, sizeof(label), "lead close RE %d missing", re);
      check(label, tuser[4] >> 4 & 0xFF, 2);
    }
    now++;
  }
  check("lead model errors", dn_m_errors(), 0);
}

// Timed intake closes and framing drops at 8 antennas and 4 layers, two beats a granule, where the
// ports fix the judgment of every first beat

#define WIDE_LAYERS 4
#define WIDE_BUDGET 2000

static int32_t wide_h[2 * NANT * WIDE_LAYERS];
static int wide_epoch;

static void make_wide_estimate(int seed) {
  for (int e = 0; e < NANT * WIDE_LAYERS; e++) {
    wide_h[2 * e] = (int32_t)((e * 977 + seed * 313) % 4001) - 2000;
    wide_h[2 * e + 1] = (int32_t)((e * 541 + seed * 719) % 3001) - 1500;
  }
}

// Send the beats of one granule in the given cycles, the last with tlast
static void send_wide(int slot, int alloc, int index, int seed, const long long *cycles, int beats) {
  int tuser = slot | wide_epoch << 8 | alloc << 12 | index << 16;
  int tdata[16];

  make_wide_estimate(seed);
  for (int beat = 0; beat < beats; beat++) {
    pack_beat(tdata, wide_h + 32 * (beat % 2), 16);
    check("wide estimate accepted", dn_m_est_beat(cycles[beat], tdata, beat == beats - 1, tuser),
          0);
  }
}

static void send_pair(int slot, int alloc, int index, int seed, long long first) {
  long long cycles[2] = {first, first + 1};
  send_wide(slot, alloc, index, seed, cycles, 2);
  now = first + 2;
}

// Table of configure_slot_table with its own budget: list positions 0 and 1 in allocation 0, 2 in
// allocation 1
static void configure_wide(int budget, int lead) {
  reg_write(0x044, budget);
  shadow_config(0, 1, 0, 0, 2, 5000, 0xFF);
  shadow_config(1, 2, 1, 4, 2, 3000, 0x0F);
  reg_write(0x030, lead);
  reg_write(0x010, 1);
}

// Send one symbol of a slot from cycle c0, with estimate pairs placed by the cycle of their first
// beat, from two cycles before c0
static void send_symbol_with(int slot, long long c0, const int *pos, const long long *pair, int pairs) {
  int32_t y[2 * NANT];
  int tdata[16];

  for (now = c0 - 2; now < c0 + NRB * 12; now++) {
    int re = (int)(now - c0);

    // Estimate beats ahead of the sample beat of their cycle
    for (int i = 0; i < pairs; i++) {
      int alloc = pos[i] < 2 ? 0 : 1;
      int index = pos[i] < 2 ? pos[i] : 0;
      int tuser = slot | wide_epoch << 8 | alloc << 12 | index << 16;
      if (pair[i] == now || pair[i] + 1 == now) {
        int second = pair[i] + 1 == now;
        make_wide_estimate(10 + pos[i]);
        pack_beat(tdata, wide_h + 32 * second, 16);
        check("wide estimate accepted", dn_m_est_beat(now, tdata, second, tuser), 0);
      }
    }
    if (re >= 0) {
      make_sample(y, re);
      pack_beat(tdata, y, NANT);
      dn_m_smp_beat(now, tdata, re == NRB * 12 - 1, slot | 1 << 8 | wide_epoch << 12);
    }
  }
}

// Read the covered REs of one symbol and check each list position for EST_MISSING, or for an
// outcome the model leaves open
static void expect_positions(const char *name, const int *missing, const int *open) {
  int tdata[8], tuser[5], known[5], tlast;
  char label[96];

  for (int re = 0; re < NRB * 12; re++) {
    int prb = re / 12;
    int pos = prb < 2 ? prb : 2;
    int status;
    if (!(prb < 2 || (prb >= 4 && prb < 6))) {
      continue;
    }
    status = dn_m_out_next(now++, tdata, &tlast, tuser, known);
    snprintf(label, sizeof(label), "%s RE %d decided", name, re);
    check(label, status, open[pos] ? DN_M_OUT_AMBIGUOUS : DN_M_OUT_EXACT);
    if (!open[pos]) {
      snprintf(label, sizeof(label), "%s RE %d missing", name, re);
      check(label, tuser[4] >> 5 & 1, missing[pos]);
    }
  }
}

static void expect_counters(const char *name, const int *before, int accepted, int closed,
                            int order, int missing) {
  const int index[4] = {6, 7, 8, 9};
  const int more[4] = {accepted, closed, order, missing};
  char label[96];
  int known;

  dn_m_settle(now);
  for (int i = 0; i < 4; i++) {
    snprintf(label, sizeof(label), "%s counter %d", name, index[i]);
    check(label, dn_m_counter(index[i], &known) - before[i], more[i]);
    snprintf(label, sizeof(label), "%s counter %d decided", name, index[i]);
    check(label, known, -1);
  }
}

static void counters_now(int *before) {
  const int index[4] = {6, 7, 8, 9};
  int known;

  dn_m_settle(now);
  for (int i = 0; i < 4; i++) {
    before[i] = dn_m_counter(index[i], &known);
  }
}

static void test_close_exact(void) {
  const int none[3] = {0, 0, 0};
  const int last_missing[3] = {0, 0, 1};
  const int two_missing[3] = {0, 1, 1};
  const int both_open[3] = {0, 1, 1};
  int before[4];
  long long x;

  printf("timed intake closes\n");
  dn_m_init(NANT, WIDE_LAYERS, NRB);
  dn_m_set_latency(1000);
  wide_epoch = 1;
  now = 100;

  // A lead close at c + 3 of the first waiting RE, with the lead above the budget. Granules that
  // end in cycle c and c + 1 are taken, and ones that end in c + 2 and c + 3 are dropped.
  configure_wide(BUDGET, BUDGET + 1000);
  now = 1000;
  boundary(5);
  send_pair(5, 0, 0, 10, 1100);
  counters_now(before);
  {
    const int pos[2] = {1, 2};
    const long long pair[2] = {1199, 1201};
    send_symbol_with(5, 1200, pos, pair, 2);
  }
  expect_positions("lead close at c", last_missing, none);
  expect_counters("lead close at c", before, 1, 1, 0, 1);

  now = 20000;
  boundary(6);
  send_pair(6, 0, 0, 10, 20100);
  counters_now(before);
  {
    const int pos[2] = {1, 2};
    const long long pair[2] = {20200, 20202};
    send_symbol_with(6, 20200, pos, pair, 2);
  }
  expect_positions("lead close at c + 1", last_missing, none);
  expect_counters("lead close at c + 1", before, 1, 1, 0, 1);

  // A lead close of D - INTAKE_LEAD after c + 2 takes a granule that ends in cycle x - 2 and drops
  // one that ends in x - 1
  now = 40000;
  reg_write(0x030, BUDGET - 250);
  boundary(7);
  send_pair(7, 0, 0, 10, 40100);
  counters_now(before);
  {
    const int pos[2] = {1, 2};
    const long long pair[2] = {40447, 40449};
    send_symbol_with(7, 40200, pos, pair, 2);
  }
  expect_positions("lead close of the deadline", last_missing, none);
  expect_counters("lead close of the deadline", before, 1, 1, 0, 1);

  // The BUDGET timer closes in x = f + BUDGET + 1, with f the cycle after the last beat of position
  // 0. A granule whose first beat comes in x - 2 is judged in x - 1 and restarts the timer.
  now = 60000;
  reg_write(0x030, 0);
  now = 60400;
  configure_wide(WIDE_BUDGET, 0);
  now = 61000;
  boundary(8);
  wide_epoch = 2;
  counters_now(before);
  send_pair(8, 0, 0, 10, 61100);
  x = 61102 + WIDE_BUDGET + 1;
  send_pair(8, 0, 1, 11, x - 2);
  send_pair(8, 1, 0, 12, x);
  send_symbol_with(8, x + 100, NULL, NULL, 0);
  expect_positions("timer, first beat in x - 2", none, none);
  expect_counters("timer, first beat in x - 2", before, 3, 0, 0, 0);

  // One whose first beat comes in x - 1 would be judged in x, when the intake closes, so it is
  // dropped with the position after it, and so is a later copy
  now = 80000;
  boundary(9);
  counters_now(before);
  send_pair(9, 0, 0, 10, 80100);
  x = 80102 + WIDE_BUDGET + 1;
  send_pair(9, 0, 1, 11, x - 1);
  send_pair(9, 1, 0, 12, x + 1);
  send_symbol_with(9, x + 100, NULL, NULL, 0);
  expect_positions("timer, first beat in x - 1", two_missing, none);
  expect_counters("timer, first beat in x - 1", before, 1, 2, 0, 2);

  // A second beat in x or later may follow a judgment that a full store moved past x, so the
  // granule and every later one of the slot are undecided
  now = 100000;
  boundary(10);
  send_pair(10, 0, 0, 10, 100100);
  x = 100102 + WIDE_BUDGET + 1;
  {
    long long cycles[2] = {x - 4, x};
    send_wide(10, 0, 1, 11, cycles, 2);
  }
  send_pair(10, 1, 0, 12, x + 2);
  send_symbol_with(10, x + 100, NULL, NULL, 0);
  expect_positions("timer, second beat in x", none, both_open);
  dn_m_settle(now);
  dn_m_counter(6, &before[0]);
  check("timer, second beat in x, counter 6 decided", before[0], 0);
  check("close model errors", dn_m_errors(), 0);
}

// The boundary of slot s + 2 in cycle b closes the intake of slot s in b + 1, so a granule of slot
// s whose last beat comes in b - 1 is taken and one whose last beat comes in b or b + 1 is dropped
// on counter 7 with its position missing. The testbench gives the beats of a cycle ahead of its
// strobe, and so does this test.
static void boundary_round(const char *name, int beats, int slot, long long b, int offset,
                           int taken) {
  int tdata[16];
  int before[4];
  int tuser = slot | wide_epoch << 8;
  int beat = 0;
  long long first = b + offset - beats + 1;

  now = b - 2000;
  boundary(slot);
  now = b - 1000;
  boundary(slot + 1);
  counters_now(before);

  // Beats up to b + offset, the strobe of b after the beat of its cycle
  make_wide_estimate(10);
  for (now = first < b ? first : b; now <= b || now <= b + offset; now++) {
    if (now >= first && now <= b + offset) {
      pack_beat(tdata, wide_h + 32 * beat++, 16);
      check("boundary estimate accepted", dn_m_est_beat(now, tdata, now == b + offset, tuser), 0);
    }
    if (now == b) {
      boundary(slot + 2);
    }
  }
  now = b + 100;
  expect_counters(name, before, taken, !taken, 0, taken ? 2 : 3);
}

static void test_boundary_granule(void) {
  printf("granules at the boundary that closes their intake\n");
  dn_m_init(NANT, WIDE_LAYERS, NRB);
  dn_m_set_latency(1000);
  wide_epoch = 1;
  now = 100;
  configure_wide(BUDGET, 0);

  boundary_round("two beats, last in b - 1", 2, 5, 3000, -1, 1);
  boundary_round("two beats, last in b", 2, 8, 6000, 0, 0);
  boundary_round("two beats, last in b + 1", 2, 11, 9000, 1, 0);
  check("boundary model errors", dn_m_errors(), 0);

  // A lone beat in b - 1 is judged in b and taken, one in b or b + 1 is judged after the close
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_wide(BUDGET, 0);
  boundary_round("one beat in b - 1", 1, 5, 3000, -1, 1);
  boundary_round("one beat in b", 1, 8, 6000, 0, 0);
  boundary_round("one beat in b + 1", 1, 11, 9000, 1, 0);
  check("one-beat boundary model errors", dn_m_errors(), 0);
}

// An intake never opens in the cycle after a boundary or an abort request. Each case ends one
// beat of the waiting slot in cycle b - 1 or t + 1 and closes that slot with a boundary two or
// three cycles later, so the cycle in which it opens decides whether the granule is taken.
static void send_lone(int slot, int alloc, int index, int seed, long long cycle) {
  now = cycle;
  send_granule(slot, 1, alloc, index, seed);
}

static void test_open_after_boundary(void) {
  int before[4];
  long long b;
  long long t;

  printf("intake opening after a boundary or an abort\n");
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();

  // Judge a beat of waiting slot 11 in boundary cycle b, closing slot 10 there. Slot 11 opens in
  // b + 2 and boundary 13 in b + 2 closes it in b + 3, so the beat is judged in b + 5 and dropped.
  b = 3000;
  now = 1000;
  boundary(10);
  send_lone(10, 0, 0, 1, 1100);
  now = 2000;
  boundary(11);
  counters_now(before);
  send_lone(11, 0, 0, 4, b - 1);
  now = b;
  boundary(12);
  now = b + 2;
  boundary(13);
  now = b + 100;
  expect_counters("granule close in a boundary cycle", before, 0, 1, 0, 5);
  check("granule close model errors", dn_m_errors(), 0);

  // Close slot 20 by its BUDGET timer in boundary cycle b, with the same beat of slot 21
  dn_m_init(NANT, NLAYER, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_wide(WIDE_BUDGET, 0);
  now = 1000;
  boundary(20);
  send_lone(20, 0, 0, 1, 1100);
  b = 1101 + WIDE_BUDGET + 1;
  now = 1500;
  boundary(21);
  counters_now(before);
  send_lone(21, 0, 0, 4, b - 1);
  now = b;
  boundary(22);
  now = b + 2;
  boundary(23);
  now = b + 100;
  expect_counters("timer close in a boundary cycle", before, 0, 1, 0, 5);
  check("timer close model errors", dn_m_errors(), 0);

  // Abort slot 30 in the boundary cycle t of slot 31. The abort closes slot 30 in t + 1, and slot
  // 31 opens in t + 2, so a beat in t + 1 is judged in t + 3 and taken ahead of the close in t + 4
  // by boundary 33.
  t = 5000;
  now = 4000;
  boundary(30);
  send_lone(30, 0, 0, 1, 4100);
  counters_now(before);
  now = t;
  check("abort in a boundary cycle", reg_write(0x02C, 1), 0);
  boundary(31);
  send_lone(31, 0, 0, 4, t + 1);
  now = t + 3;
  boundary(33);
  now = t + 100;
  expect_counters("abort in a boundary cycle", before, 1, 0, 0, 2);
  check("abort opening model errors", dn_m_errors(), 0);
}

// A badly framed granule is judged at its first beat like any other. The granules it skips are
// missing, a later copy of one of them is dropped, and its own position stays open.
static void test_frame_skip(void) {
  const int middle_missing[3] = {0, 1, 0};
  const int two_missing[3] = {0, 1, 1};
  const int none[3] = {0, 0, 0};
  int before[4];
  long long cycles[3];

  printf("framing drop that skips ahead\n");
  dn_m_init(NANT, WIDE_LAYERS, NRB);
  dn_m_set_latency(1000);
  wide_epoch = 1;
  now = 100;
  configure_wide(BUDGET, 2048);

  // Early tlast at position 2, then a copy of position 1 and a good position 2
  now = 1000;
  boundary(5);
  counters_now(before);
  send_pair(5, 0, 0, 10, 1100);
  cycles[0] = 1110;
  send_wide(5, 1, 0, 12, cycles, 1);
  send_pair(5, 0, 1, 11, 1120);
  send_pair(5, 1, 0, 12, 1130);
  send_symbol_with(5, 1200, NULL, NULL, 0);
  expect_positions("early tlast ahead", middle_missing, none);
  expect_counters("early tlast ahead", before, 2, 0, 2, 1);

  // Late tlast at position 2
  now = 20000;
  boundary(6);
  counters_now(before);
  send_pair(6, 0, 0, 10, 20100);
  cycles[0] = 20110;
  cycles[1] = 20111;
  cycles[2] = 20112;
  send_wide(6, 1, 0, 12, cycles, 3);
  send_pair(6, 0, 1, 11, 20120);
  send_pair(6, 1, 0, 12, 20130);
  send_symbol_with(6, 20200, NULL, NULL, 0);
  expect_positions("late tlast ahead", middle_missing, none);
  expect_counters("late tlast ahead", before, 2, 0, 2, 1);

  // At the next position the framing drop marks nothing missing
  now = 40000;
  boundary(7);
  counters_now(before);
  send_pair(7, 0, 0, 10, 40100);
  cycles[0] = 40110;
  send_wide(7, 0, 1, 11, cycles, 1);
  send_pair(7, 0, 1, 11, 40120);
  send_pair(7, 1, 0, 12, 40130);
  send_symbol_with(7, 40200, NULL, NULL, 0);
  expect_positions("early tlast in order", none, none);
  expect_counters("early tlast in order", before, 3, 0, 1, 0);

  // A badly framed granule of the current slot closes the intake of the slot before, whose
  // outstanding granules are then missing and whose later granules are dropped
  now = 60000;
  boundary(8);
  counters_now(before);
  send_pair(8, 0, 0, 10, 60100);
  now = 60500;
  boundary(9);
  cycles[0] = 60600;
  send_wide(9, 0, 0, 10, cycles, 1);
  send_pair(8, 0, 1, 11, 60610);
  send_pair(9, 0, 0, 10, 60620);
  send_pair(9, 0, 1, 11, 60630);
  send_pair(9, 1, 0, 12, 60640);
  send_symbol_with(8, 60700, NULL, NULL, 0);
  expect_positions("framing drop closing the slot before", two_missing, none);
  send_symbol_with(9, 61100, NULL, NULL, 0);
  expect_positions("framing drop of the current slot", none, none);
  expect_counters("framing drop of the current slot", before, 4, 1, 1, 2);
  check("framing skip model errors", dn_m_errors(), 0);
}

// Truncated REs at 32 antennas, where an RE takes two beats

static void send_re_beats(int re, int beats, int tlast, int tuser) {
  int32_t y[64];
  int tdata[16];

  for (int k = 0; k < 32; k++) {
    y[2 * k] = (int32_t)((re * 37 + k * 1013) % 6001) - 3000;
    y[2 * k + 1] = (int32_t)((re * 53 + k * 331) % 5001) - 2500;
  }
  for (int beat = 0; beat < beats; beat++) {
    pack_beat(tdata, y + 32 * beat, 16);
    check("truncated sample beat", dn_m_smp_beat(now, tdata, tlast && beat == beats - 1, tuser),
          DN_M_OK);
    now++;
  }
}

static void expect_truncated(const char *name, int flags, int alloc, int layers, int sym, int slot,
                             int epoch) {
  int tdata[8], tuser[5], known[5], tlast;
  char label[96];

  snprintf(label, sizeof(label), "%s status", name);
  check(label, dn_m_out_next(now++, tdata, &tlast, tuser, known), DN_M_OUT_EXACT);
  snprintf(label, sizeof(label), "%s data", name);
  check(label, tdata[0] | tdata[1] | tuser[0], 0);
  snprintf(label, sizeof(label), "%s tlast", name);
  check(label, tlast, 1);
  snprintf(label, sizeof(label), "%s user known", name);
  check(label, known[4], -1);
  snprintf(label, sizeof(label), "%s user", name);
  check(label, tuser[4] & known[4],
        (int)(((uint32_t)epoch | (uint32_t)flags << 4 | (uint32_t)alloc << 12 |
               (uint32_t)sym << 16 | (uint32_t)slot << 20 | (uint32_t)layers << 28) &
              (uint32_t)known[4]));
}

static void test_truncate(void) {
  int tdata[8], tuser[5], known[5], tlast;
  int value;

  printf("truncated REs\n");
  dn_m_init(32, 2, NRB);
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();
  now = 200 + VAL;
  boundary(5);

  // A symbol that ends in the first beat of its first RE, in allocation 0
  now = 300 + VAL;
  send_re_beats(0, 1, 1, 5 | 3 << 8 | 1 << 12);
  expect_truncated("first RE", 0x40, 0, 1, 3, 5, 1);

  // Another epoch up to PRB 2, then a truncated RE in PRB 2, which no allocation covers
  for (int re = 0; re < 30; re++) {
    send_re_beats(re, 2, 0, 5 | 4 << 8 | (re < 24 ? 0 : 1) << 12);
  }
  send_re_beats(30, 1, 1, 5 | 4 << 8 | 1 << 12);
  for (int re = 0; re < 24; re++) {
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
    check("mismatch ahead of the uncovered RE", (tuser[4] >> 4) & 0xFF, 0x04);
  }
  check("uncovered truncated RE not output", dn_m_out_pending(), 0);

  // A truncated RE of another epoch in allocation 1
  for (int re = 0; re < 48; re++) {
    send_re_beats(re, 2, 0, 5 | 5 << 8);
  }
  send_re_beats(48, 1, 1, 5 | 5 << 8);
  for (int re = 0; re < 24; re++) {
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
  }
  expect_truncated("other epoch", 0x44, 1, 2, 5, 5, 1);

  // A truncated RE of an unknown slot
  send_re_beats(0, 1, 1, 9 | 6 << 8 | 1 << 12);
  expect_truncated("unknown slot", 0x50, 0, 0, 6, 9, 1);

  // Counters
  dn_m_settle(now);
  check("truncated RE out", dn_m_counter(0, &value), 1 + 24 + 25 + 1);
  check("truncated not missing", dn_m_counter(5, &value), 0);
  check("truncated counted", dn_m_counter(20, &value), 3);
  check("truncated epoch", dn_m_counter(3, &value), 24 + 25);
  check("truncated uncovered", dn_m_counter(1, &value), 7 + 24);
  check("truncated unknown", dn_m_counter(4, &value), 1);
  check("truncated late", dn_m_counter(2, &value), 0);
  check("counter 20 read in e + 1", reg_read(0x0D0, &value), 2);
  now++;
  check("counter 20 read", reg_read(0x0D0, &value), 3);
  check("counter 20 decided", value, -1);
  check("past counter 24", dn_m_axil_read(now, 0x0E4, &value, tuser), 2);

  // An aborted truncated RE carries ABORTED alone
  check("truncate abort", reg_write(0x02C, 1), 0);
  now += 10;
  send_re_beats(0, 1, 1, 5 | 7 << 8 | 1 << 12);
  expect_truncated("aborted", 0x20, 0, 1, 7, 5, 1);
  now += 10;
  dn_m_settle(now);
  check("aborted truncated", dn_m_counter(17, &value), 1);
  check("aborted truncated not counted", dn_m_counter(20, &value), 3);
  check("aborted truncated not missing", dn_m_counter(5, &value), 0);
  check("truncated model errors", dn_m_errors(), 0);
}

// Interference-rejection combining

#define IRC_BEATS 4
#define IRC_USER_BITS (0x7Fu << 25)

// Noise variance of the IRC allocation, and a group whose covariance entry is all zero
static int irc_noise = 4000;
static int irc_zero_group = -1;
static int irc_mask = 0xFF;

// Allocation 0 is IRC with one layer on PRBs 0 to 7 at 1-PRB granules and 4-PRB groups, so the list
// is group 0, group 1, granules 0 to 7 and granule 0 of the MMSE allocation 1 on PRBs 12 and 13
static void configure_irc_table(int mmse_extra) {
  reg_write(0x044, BUDGET);
  shadow_config(0, 1, 0, 0, 8, irc_noise, irc_mask);
  reg_write(0x100, 1 | 1 << 4 | 1 << 10 | 0 << 12);
  shadow_config(1, 2, 1, 12, 2, 3000, 0xFF);
  reg_write(0x110, 1 | 2 << 4 | 1 << 8 | mmse_extra << 10 | 12 << 16);
  reg_write(0x010, 1);
}

// Raw covariance entry of a group: exponents 1 and 0 in turn, a strong diagonal and small
// off-diagonal terms
static void make_cov_raw(int group, uint32_t *raw) {
  memset(raw, 0, DN_COV_WORDS * sizeof(uint32_t));
  if (group == irc_zero_group) {
    return;
  }
  for (int k = 0; k < NANT; k++) {
    raw[k / 2] |= (uint32_t)(k % 2 == 0) << (16 * (k % 2));
  }
  for (int i = 0; i < NANT; i++) {
    for (int j = i; j < NANT; j++) {
      int e = i * NANT - i * (i - 1) / 2 + (j - i);
      uint32_t re = i == j ? 3000u + 10u * (uint32_t)group + 97u * (uint32_t)i
                           : (uint32_t)((e * 37 + group * 11) % 400) - 200u;
      uint32_t im = i == j ? 0 : (uint32_t)((e * 53 + group * 7) % 300) - 150u;
      raw[16 + e] = (re & 0xFFFF) | im << 16;
    }
  }
}

// Covariance entry of a group, tlast on beat last_beat
static void send_cov(int slot, int epoch, int alloc, int group, int last_beat) {
  uint32_t raw[DN_COV_WORDS];

  make_cov_raw(group, raw);
  for (int beat = 0; beat <= last_beat; beat++) {
    check("covariance beat accepted",
          dn_m_est_beat(now, (const int *)&raw[16 * beat], beat == last_beat,
                        slot | epoch << 8 | alloc << 12 | group << 16 | 1 << 25),
          0);
    now++;
  }
}

static void send_granule_user(int slot, int epoch, int alloc, int index, int seed,
                              uint32_t extra) {
  int32_t h[2 * NANT * NLAYER];
  int tdata[16];

  make_estimate(h, seed);
  pack_beat(tdata, h, 16);
  check("estimate accepted",
        dn_m_est_beat(now, tdata, 1,
                      (int)((uint32_t)(slot | epoch << 8 | alloc << 12 | index << 16) | extra)),
        0);
  now++;
}

// Send granules first to last of allocation 0
static void send_irc_granules(int slot, int epoch, int first, int last) {
  for (int index = first; index <= last; index++) {
    send_granule(slot, epoch, 0, index, 20 + index);
  }
}

// Check the flags of allocation 0 per 4-PRB group and the MMSE REs of allocation 1, which take
// their exact outputs from the arithmetic
static void check_irc_symbol(const char *name, int slot, int sym, int epoch,
                             const int *group_flags, int irc_status, int mmse_seed) {
  int tdata[8], tuser[5], known[5], tlast;
  int32_t h[512];
  char label[96];

  for (int re = 0; re < NRB * 12; re++) {
    int prb = re / 12;
    int status;

    if (!(prb < 8 || (prb >= 12 && prb < 14))) {
      continue;
    }
    status = dn_m_out_next(now, tdata, &tlast, tuser, known);
    if (prb < 8) {
      int flags = group_flags[prb / 4];
      snprintf(label, sizeof(label), "%s RE %d status", name, re);
      check(label, status, flags ? DN_M_OUT_EXACT : irc_status);
      if (!flags) {
        uint32_t raw[DN_COV_WORDS];
        int32_t y[64] = {0};
        int32_t out[16];
        dn_cov_t cov;
        dn_granule_t w;
        uint32_t singular;
        make_cov_raw(prb / 4, raw);
        singular = dn_cov_invert(NANT, (uint32_t)irc_mask, (uint32_t)irc_noise, 16, raw, &cov);
        memset(h, 0, sizeof(h));
        make_estimate(h, 20 + prb);
        make_sample(y, re);
        dn_granule_irc(NANT, NLAYER, 1, (uint32_t)irc_mask, 16, h, cov.q, cov.qexp,
                       (singular & DN_GFLAG_NEAR_SINGULAR) != 0, 0, &w);
        dn_equalize(NANT, 1, &w.w[0][0][0], w.wexp, 12, y, out);
        snprintf(label, sizeof(label), "%s IRC RE %d data", name, re);
        check(label, tdata[0], (int)(((uint32_t)out[0] & 0xFFFF) | ((uint32_t)out[1] << 16)));
        snprintf(label, sizeof(label), "%s IRC RE %d sinr", name, re);
        check(label, tuser[0] & 0xFFFF, (int)(w.sinr[0] & 0xFFFF));
        flags = (int)(w.flags & DN_GFLAG_NEAR_SINGULAR);
      }
      snprintf(label, sizeof(label), "%s RE %d identity", name, re);
      check(label, (uint32_t)tuser[4] & 0xFFFFF00Fu,
            (uint32_t)epoch | (uint32_t)sym << 16 | (uint32_t)slot << 20 | 1u << 28);
      if (status == DN_M_OUT_EXACT) {
        snprintf(label, sizeof(label), "%s RE %d flags", name, re);
        check(label, (tuser[4] >> 4) & 0xFF, flags);
      }
      if (group_flags[prb / 4]) {
        snprintf(label, sizeof(label), "%s RE %d zeroed", name, re);
        check(label, tdata[0] | tuser[0], 0);
      }
    } else {
      int32_t y[64] = {0};
      int32_t out[16];
      dn_granule_t w;
      memset(h, 0, sizeof(h));
      make_estimate(h, mmse_seed);
      make_sample(y, re);
      dn_granule(NANT, NLAYER, 2, 0xFF, 3000, 16, h, &w);
      dn_equalize(NANT, 2, &w.w[0][0][0], w.wexp, 12, y, out);
      snprintf(label, sizeof(label), "%s MMSE RE %d status", name, re);
      check(label, status, DN_M_OUT_EXACT);
      snprintf(label, sizeof(label), "%s MMSE RE %d data", name, re);
      check(label, tdata[0], (int)(((uint32_t)out[0] & 0xFFFF) | ((uint32_t)out[1] << 16)));
      snprintf(label, sizeof(label), "%s MMSE RE %d user", name, re);
      check(label, tuser[4],
            (int)((uint32_t)epoch | (w.flags & 1) << 4 | 1u << 12 | (uint32_t)sym << 16 |
                  (uint32_t)slot << 20 | 2u << 28));
    }
    now++;
  }
}

// Counters 21 to 24 and 6 to 9 since a reading taken before
static void expect_irc_counters(const char *name, const int *before, int accepted, int dropped,
                                int missing, int re_missing, int granules) {
  const int index[5] = {21, 22, 23, 24, 6};
  const int want[5] = {accepted, dropped, missing, re_missing, granules};
  char label[96];
  int known;

  dn_m_settle(now);
  for (int i = 0; i < 5; i++) {
    snprintf(label, sizeof(label), "%s counter %d", name, index[i]);
    check(label, dn_m_counter(index[i], &known) - before[index[i]], want[i]);
    snprintf(label, sizeof(label), "%s counter %d decided", name, index[i]);
    check(label, known, -1);
  }
}

static void irc_counters_now(int *before) {
  int known;
  for (int i = 0; i < 25; i++) {
    before[i] = dn_m_counter(i, &known);
  }
}

// Start a slot of the IRC table, entries from 100 cycles after its boundary
static void irc_slot(int slot, long long start) {
  now = start;
  boundary(slot);
  now = start + 100;
}

// Covariance inverter and whitening timings of dn_pkg at NANT = 8 and NLAYER = 2 with
// CINV_MACS = 4 and WHT_MACS = 4, which the cycle estimate of an IRC table needs
static void irc_timing(void) { dn_m_set_irc_timing(390, 590, 295, 2, 53, 34); }

static void test_irc(void) {
  const int present[2] = {0, 0};
  const int second_missing[2] = {0, 0x80};
  const int first_missing[2] = {0x80, 0};
  const int both_missing[2] = {0x80, 0x80};
  int before[25];
  int value;

  printf("interference-rejection combining\n");
  dn_m_init(NANT, NLAYER, NRB);
  irc_timing();
  dn_m_set_latency(1000);
  now = 100;
  configure_irc_table(0);
  check("IRC table descriptor", reg_read(0x100, NULL), 1 | 1 << 4 | 1 << 10);

  // Groups and granules in list order, and MMSE granule with tuser[31:25] set
  irc_counters_now(before);
  irc_slot(5, 200 + VAL);
  send_cov(5, 1, 0, 0, IRC_BEATS - 1);
  send_cov(5, 1, 0, 1, IRC_BEATS - 1);
  send_irc_granules(5, 1, 0, 7);
  send_granule_user(5, 1, 1, 0, 3, IRC_USER_BITS);
  send_symbol(5, 3, 1);
  check_irc_symbol("in order", 5, 3, 1, present, DN_M_OUT_EXACT, 3);
  expect_irc_counters("in order", before, 2, 0, 0, 0, 9);
  check("in order est error", dn_m_irq_status(&value) & 0x10, 0);

  // Group 1 skipped: granules 0 to 3 skip nothing, granule 4 is taken with no covariance
  irc_counters_now(before);
  irc_slot(6, 20000);
  send_cov(6, 1, 0, 0, IRC_BEATS - 1);
  send_irc_granules(6, 1, 0, 7);
  send_granule(6, 1, 1, 0, 4);
  send_symbol(6, 3, 1);
  check_irc_symbol("group skipped", 6, 3, 1, second_missing, DN_M_OUT_EXACT, 4);
  expect_irc_counters("group skipped", before, 1, 0, 1, 4 * 12, 9);
  check("group skipped est error", dn_m_irq_status(&value) & 0x10, 0x10);

  // Group 0 repeated: the copy is dropped and group 1 still follows
  irc_counters_now(before);
  irc_slot(7, 40000);
  send_cov(7, 1, 0, 0, IRC_BEATS - 1);
  send_cov(7, 1, 0, 0, IRC_BEATS - 1);
  send_cov(7, 1, 0, 1, IRC_BEATS - 1);
  send_irc_granules(7, 1, 0, 7);
  send_granule(7, 1, 1, 0, 5);
  send_symbol(7, 3, 1);
  check_irc_symbol("group repeated", 7, 3, 1, present, DN_M_OUT_EXACT, 5);
  expect_irc_counters("group repeated", before, 2, 1, 0, 0, 9);

  // Groups out of order: group 1 skips group 0, whose late entry is dropped
  irc_counters_now(before);
  irc_slot(8, 60000);
  send_cov(8, 1, 0, 1, IRC_BEATS - 1);
  send_cov(8, 1, 0, 0, IRC_BEATS - 1);
  send_irc_granules(8, 1, 0, 7);
  send_granule(8, 1, 1, 0, 6);
  send_symbol(8, 3, 1);
  check_irc_symbol("groups reordered", 8, 3, 1, first_missing, DN_M_OUT_EXACT, 6);
  expect_irc_counters("groups reordered", before, 1, 1, 1, 4 * 12, 9);

  // A granule of group 1 before its entry marks the group missing, and the entry is dropped
  irc_counters_now(before);
  irc_slot(9, 80000);
  send_cov(9, 1, 0, 0, IRC_BEATS - 1);
  send_irc_granules(9, 1, 0, 4);
  send_cov(9, 1, 0, 1, IRC_BEATS - 1);
  send_irc_granules(9, 1, 5, 7);
  send_granule(9, 1, 1, 0, 7);
  send_symbol(9, 3, 1);
  check_irc_symbol("granule first", 9, 3, 1, second_missing, DN_M_OUT_EXACT, 7);
  expect_irc_counters("granule first", before, 1, 1, 1, 4 * 12, 9);

  // An entry with an early tlast is dropped with its position left open, so a copy is taken
  irc_counters_now(before);
  irc_slot(10, 100000);
  send_cov(10, 1, 0, 0, IRC_BEATS - 2);
  send_cov(10, 1, 0, 0, IRC_BEATS - 1);
  send_cov(10, 1, 0, 1, IRC_BEATS);
  send_irc_granules(10, 1, 0, 7);
  send_granule(10, 1, 1, 0, 8);
  send_symbol(10, 3, 1);
  check_irc_symbol("framing", 10, 3, 1, second_missing, DN_M_OUT_EXACT, 8);
  expect_irc_counters("framing", before, 1, 2, 1, 4 * 12, 9);

  // Entries of another epoch, beyond the groups and of a later slot's tag are dropped
  irc_counters_now(before);
  irc_slot(11, 120000);
  send_cov(11, 2, 0, 0, IRC_BEATS - 1);
  send_cov(11, 1, 0, 2, IRC_BEATS - 1);
  send_irc_granules(11, 1, 0, 7);
  send_granule(11, 1, 1, 0, 9);
  send_symbol(11, 3, 1);
  check_irc_symbol("epoch and range", 11, 3, 1, both_missing, DN_M_OUT_EXACT, 9);
  expect_irc_counters("epoch and range", before, 0, 2, 2, 8 * 12, 9);

  // No entry at all: the lead close marks both groups and every granule missing
  irc_counters_now(before);
  irc_slot(12, 140000);
  send_symbol(12, 1, 1);
  now = 140100 + BUDGET;
  dn_m_settle(now);
  check("lead close groups missing", dn_m_counter(23, &value) - before[23], 2);
  check("lead close granules missing", dn_m_counter(9, &value) - before[9], 9);
  while (dn_m_out_pending() > 0) {
    int tdata[8], tuser[5], known[5], tlast;
    dn_m_out_next(now++, tdata, &tlast, tuser, known);
    check("lead close RE missing", (tuser[4] >> 4) & 0xFF, 0x02);
  }

  // An abort in the middle of an entry counts it with counter 18
  irc_counters_now(before);
  irc_slot(13, 160000);
  {
    int tdata[16] = {0};
    long long t;
    for (int beat = 0; beat < IRC_BEATS; beat++) {
      if (beat == 2) {
        t = now;
        check("abort in an entry", reg_write(0x02C, 1), 0);
      }
      dn_m_est_beat(now, tdata, beat == IRC_BEATS - 1, 13 | 1 << 8 | 1 << 25);
      now++;
    }
    now = t + 2000;
    dn_m_abort_done(now);
  }
  dn_m_settle(now);
  check("aborted entry", dn_m_counter(18, &value) - before[18], 1);
  check("aborted entry not dropped", dn_m_counter(22, &value) - before[22], 0);
  check("aborted entry no group missing", dn_m_counter(23, &value) - before[23], 0);
  if (dn_m_errors()) {
    printf("model error: %s\n", dn_m_message());
  }
  check("IRC model errors", dn_m_errors(), 0);
}

// A close of the BUDGET timer in the middle of a group, a rank-deficient group with NOISE_VAR = 0,
// and entries that are granules or are dropped by their allocation
static void test_irc_close(void) {
  const int present[2] = {0, 0};
  uint32_t raw[DN_COV_WORDS];
  dn_cov_t cov;
  int before[25];
  int value;

  printf("IRC intake close and near-singular groups\n");
  dn_m_init(NANT, NLAYER, NRB);
  irc_timing();
  dn_m_set_latency(1000);
  irc_noise = 0;
  irc_zero_group = 0;
  now = 100;
  configure_irc_table(0);

  // Group 0 of rank zero with no load is floored, so its granules are near-singular
  irc_counters_now(before);
  irc_slot(5, 200 + VAL);
  send_cov(5, 1, 0, 0, IRC_BEATS - 1);
  send_cov(5, 1, 0, 1, IRC_BEATS - 1);
  send_irc_granules(5, 1, 0, 7);
  send_granule(5, 1, 1, 0, 3);
  send_symbol(5, 3, 1);
  make_cov_raw(0, raw);
  check("rank zero group flagged", dn_cov_invert(NANT, 0xFF, 0, 16, raw, &cov) & 1, 1);
  check_irc_symbol("rank zero", 5, 3, 1, present, DN_M_OUT_EXACT, 3);
  dn_m_settle(now);
  check("rank zero near-singular granules", dn_m_counter(11, &value) - before[11], 4);
  check("rank zero near-singular interrupt", dn_m_irq_status(&value) & 0x08, 0x08);
  irc_noise = 4000;
  irc_zero_group = -1;

  // The BUDGET timer closes the intake after group 0 and two of its granules. BUDGET must also
  // hold the cycle estimate of the table, which counts the covariance inversion.
  irc_counters_now(before);
  now = 20000;
  reg_write(0x044, 2000);
  reg_write(0x010, 1);
  now = 20000 + VAL + 10;
  boundary(6);
  now += 100;
  send_cov(6, 2, 0, 0, IRC_BEATS - 1);
  send_irc_granules(6, 2, 0, 0);
  now += 2100;
  dn_m_settle(now);
  check("timer close groups missing", dn_m_counter(23, &value) - before[23], 1);
  check("timer close granules missing", dn_m_counter(9, &value) - before[9], 8);
  check("timer close entries accepted", dn_m_counter(21, &value) - before[21], 1);
  check("timer close granule accepted", dn_m_counter(6, &value) - before[6], 1);

  // tuser[25] on an MMSE allocation of an IRC slot is a granule, and an entry of a slot the block
  // no longer holds is a granule of the wrong length
  irc_counters_now(before);
  now = 40000;
  boundary(7);
  now += 100;
  send_cov(7, 2, 1, 0, IRC_BEATS - 1);
  send_cov(4, 2, 0, 0, IRC_BEATS - 1);
  dn_m_settle(now);
  check("MMSE entry with tuser[25] framed as a granule", dn_m_counter(8, &value) - before[8], 2);
  check("no covariance drop", dn_m_counter(22, &value) - before[22], 0);
  check("IRC close model errors", dn_m_errors(), 0);
}

// Half the antennas masked in IRC mode, then a commit that makes allocation 0 MMSE at the boundary
// of the next slot while the IRC slot before it still takes its covariance entries
static void test_irc_switch(void) {
  const int present[2] = {0, 0};
  int before[25];
  int value;

  printf("IRC with masked antennas and a switch to MMSE\n");
  dn_m_init(NANT, NLAYER, NRB);
  irc_timing();
  dn_m_set_latency(1000);
  irc_mask = 0x0F;
  now = 100;
  configure_irc_table(0);
  irc_counters_now(before);
  irc_slot(5, 200 + VAL);
  send_cov(5, 1, 0, 0, IRC_BEATS - 1);
  send_cov(5, 1, 0, 1, IRC_BEATS - 1);
  send_irc_granules(5, 1, 0, 7);
  send_granule(5, 1, 1, 0, 3);
  send_symbol(5, 3, 1);
  check_irc_symbol("masked", 5, 3, 1, present, DN_M_OUT_EXACT, 3);
  expect_irc_counters("masked", before, 2, 0, 0, 0, 9);
  irc_mask = 0xFF;

  // Commit the table with allocation 0 in MMSE mode in slot 6, applied at the boundary of slot 7
  now = 12000;
  boundary(6);
  now = 12050;
  shadow_config(0, 1, 0, 0, 8, 4000, 0xFF);
  reg_write(0x010, 1);
  now = 12500;
  send_cov(6, 1, 0, 0, IRC_BEATS - 1);
  now = 14000;
  boundary(7);
  check("epoch after the switch", dn_m_active_epoch(14001), 2);

  // Slot 6 is previous and keeps IRC, so its entry is still a covariance entry
  irc_counters_now(before);
  now = 14100;
  send_cov(6, 1, 0, 1, IRC_BEATS - 1);
  dn_m_settle(now);
  check("previous slot entry accepted", dn_m_counter(21, &value) - before[21], 1);

  // In slot 7 the same tuser names an MMSE allocation, so the entry is a granule of 4 beats and is
  // dropped for its framing on counter 8
  irc_counters_now(before);
  send_cov(7, 2, 0, 0, IRC_BEATS - 1);
  dn_m_settle(now);
  check("MMSE slot entry is a granule", dn_m_counter(8, &value) - before[8], 1);
  check("MMSE slot entry not a covariance entry", dn_m_counter(22, &value) - before[22], 0);
  check("IRC switch model errors", dn_m_errors(), 0);
}

// An MMSE table with tuser[31:25] set on every granule gives the outputs of the same table with
// them clear, and an entry of an MMSE allocation with tuser[25] set is a granule
static void test_irc_mmse_bits(void) {
  const expect_t normal[3] = {
      {0, 1, 5000, 0xFF, 1, 0}, {0, 1, 5000, 0xFF, 2, 0}, {1, 2, 3000, 0x0F, 3, 0}};
  int value;

  printf("MMSE granules with tuser[31:25] set\n");
  dn_m_init(NANT, NLAYER, NRB);
  irc_timing();
  dn_m_set_latency(1000);
  now = 100;
  configure_slot_table();
  now = 200 + VAL;
  boundary(5);
  now = 300 + VAL;
  send_granule_user(5, 1, 0, 0, 1, IRC_USER_BITS);
  send_granule_user(5, 1, 0, 1, 2, IRC_USER_BITS);
  send_granule_user(5, 1, 1, 0, 3, 1u << 25);
  send_symbol(5, 3, 1);
  check_symbol("MMSE with tuser[31:25]", 5, 3, 1, normal, 0);
  dn_m_settle(now);
  check("MMSE bits granules", dn_m_counter(6, &value), 3);
  check("MMSE bits no covariance", dn_m_counter(21, &value) + dn_m_counter(22, &value), 0);
  check("MMSE bits model errors", dn_m_errors(), 0);
}

int main(void) {
  test_registers();
  test_commit();
  test_irq_cycles();
  test_commit_edge();
  test_counter_cycles();
  test_data_counter_cycles();
  test_frame_cycles();
  test_estimate();
  test_datapath();
  test_unknown();
  test_expiry();
  test_expiry_in_block();
  test_expiry_abort();
  test_slot_skip();
  test_boundary_context();
  test_abort();
  test_lead();
  test_close_exact();
  test_boundary_granule();
  test_open_after_boundary();
  test_frame_skip();
  test_truncate();
  test_irc();
  test_irc_close();
  test_irc_switch();
  test_irc_mmse_bits();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

#endif
