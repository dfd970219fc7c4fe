// Reference arithmetic self-test

// Testbench builds link every C file of this folder, so the program is only
// compiled when DN_TEST_MAIN is defined.
#ifdef DN_TEST_MAIN

#include <stdio.h>
#include <string.h>

#include "dn_arith.h"

static int passed;
static int failed;

static void check(const char *name, long long got, long long expected) {
  if (got == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got %lld, expected %lld\n", name, got, expected);
  }
}

static void check_block(const char *name, const int32_t *got, const int32_t *expected, int count) {
  char label[96];

  for (int i = 0; i < count; i++) {
    snprintf(label, sizeof(label), "%s[%d]", name, i);
    check(label, got[i], expected[i]);
  }
}

static void test_helpers(void) {
  dn_wide_t set_a[2] = {12, -5};
  dn_wide_t set_b[2] = {14, 1};
  dn_wide_t set_c[1] = {1};
  dn_wide_t set_d[3] = {0, 0, 0};

  printf("helpers\n");

  // bitlen
  check("bitlen 0", dn_bitlen(0), 0);
  check("bitlen 1", dn_bitlen(1), 1);
  check("bitlen 255", dn_bitlen(255), 8);
  check("bitlen 256", dn_bitlen(256), 9);
  check("bitlen 2^63", dn_bitlen((dn_wide_t)1 << 63), 64);
  check("bitlen 2^100", dn_bitlen((dn_wide_t)1 << 100), 101);

  // rhaz ties go away from zero
  check("rhaz 5,1", (long long)dn_rhaz(5, 1), 3);
  check("rhaz -5,1", (long long)dn_rhaz(-5, 1), -3);
  check("rhaz 3,1", (long long)dn_rhaz(3, 1), 2);
  check("rhaz -3,1", (long long)dn_rhaz(-3, 1), -2);
  check("rhaz 6,2", (long long)dn_rhaz(6, 2), 2);
  check("rhaz -6,2", (long long)dn_rhaz(-6, 2), -2);
  check("rhaz 5,2", (long long)dn_rhaz(5, 2), 1);
  check("rhaz 7,2", (long long)dn_rhaz(7, 2), 2);
  check("rhaz -1,1", (long long)dn_rhaz(-1, 1), -1);
  check("rhaz 3,-2", (long long)dn_rhaz(3, -2), 12);
  check("rhaz -3,0", (long long)dn_rhaz(-3, 0), -3);

  // trunc
  check("trunc 7,1", (long long)dn_trunc(7, 1), 3);
  check("trunc 3,-4", (long long)dn_trunc(3, -4), 48);

  // Symmetric saturation
  check("sat 2^23,24", (long long)dn_sat(1 << 23, 24), 8388607);
  check("sat -2^23,24", (long long)dn_sat(-(1 << 23), 24), -8388607);
  check("sat 100,24", (long long)dn_sat(100, 24), 100);
  check("sat -40000,16", (long long)dn_sat(-40000, 16), -32767);
  check("sat 131072,18", (long long)dn_sat(131072, 18), 131071);

  // Redundant sign bits
  check("rsb 0", dn_rsb16(0), 15);
  check("rsb -1", dn_rsb16(-1), 15);
  check("rsb 1", dn_rsb16(1), 14);
  check("rsb -2", dn_rsb16(-2), 14);
  check("rsb 0x7fff", dn_rsb16(0x7FFF), 0);
  check("rsb -32768", dn_rsb16(-32768), 0);
  check("rsb 0x3fff", dn_rsb16(0x3FFF), 1);
  check("rsb -16384", dn_rsb16(-16384), 1);

  // blocknorm
  check("blocknorm shift", dn_blocknorm(set_a, 2, 3), 2);
  check("blocknorm a0", (long long)set_a[0], 3);
  check("blocknorm a1", (long long)set_a[1], -1);
  check("blocknorm sat shift", dn_blocknorm(set_b, 2, 3), 2);
  check("blocknorm sat b0", (long long)set_b[0], 3);
  check("blocknorm sat b1", (long long)set_b[1], 0);
  check("blocknorm left shift", dn_blocknorm(set_c, 1, 24), -22);
  check("blocknorm left c0", (long long)set_c[0], 1 << 22);
  check("blocknorm zero shift", dn_blocknorm(set_d, 3, 24), 0);
}

static void test_recip(void) {
  printf("recip\n");

  // Seed table ends
  check("seed 0", dn_recip_seed(0), 16647160);
  check("seed 1", dn_recip_seed(1), 16393005);
  check("seed 63", dn_recip_seed(63), 8421505);

  // Two Newton-Raphson iterations
  check("recip 1.0", dn_recip(1u << 23), 16777215);
  check("recip 1.5", dn_recip(0xC00000u), 11184810);
  check("recip max", dn_recip(0xFFFFFFu), 8388608);
  check("recip 1+2^-16", dn_recip(8388736u), 16776960);
}

static void test_inv2(void) {
  int32_t out[4];
  int exponent;
  int flag;

  printf("inv2\n");

  // Diagonal block at full scale
  flag = dn_inv2(1 << 22, 0, 0, 1 << 22, 0, 16, out, &exponent);
  check_block("inv2 identity", out, (const int32_t[]){8388608 - 1, 0, 0, 8388607}, 4);
  check("inv2 identity exp", exponent, -45);
  check("inv2 identity flag", flag, 0);

  // Unequal diagonal
  flag = dn_inv2(4194368, 0, 0, 1 << 22, 0, 16, out, &exponent);
  check_block("inv2 diag", out, (const int32_t[]){8388480, 0, 0, 8388607}, 4);
  check("inv2 diag exp", exponent, -45);
  check("inv2 diag flag", flag, 0);

  // Singular block, determinant replaced by the floor
  flag = dn_inv2(1 << 22, 1 << 22, 0, 1 << 22, 0, 16, out, &exponent);
  check_block("inv2 singular", out, (const int32_t[]){8388607, -8388607, 0, 8388607}, 4);
  check("inv2 singular exp", exponent, -28);
  check("inv2 singular flag", flag, 1);

  // Zero block, both pivots raised to the floor
  flag = dn_inv2(0, 0, 0, 0, 0, 16, out, &exponent);
  check_block("inv2 zero", out, (const int32_t[]){8388607, 0, 0, 8388607}, 4);
  check("inv2 zero exp", exponent, -46);
  check("inv2 zero flag", flag, 1);

  // Block exponent moves the floor: F = 2^10 at E = 4 is 2^6
  flag = dn_inv2(32, 0, 0, 1 << 22, 4, 1 << 10, out, &exponent);
  check("inv2 exp floor flag", flag, 1);
  check("inv2 exp floor exp", exponent, -47 - 6 - 4 + 23);

  // A floor that rounds to zero is held at one
  flag = dn_inv2(1 << 22, 0, 0, 1 << 22, 40, 16, out, &exponent);
  check_block("inv2 floor one", out, (const int32_t[]){8388607, 0, 0, 8388607}, 4);
  check("inv2 floor one exp", exponent, -85);
  check("inv2 floor one flag", flag, 0);
  flag = dn_inv2(0, 0, 0, 0, 40, 16, out, &exponent);
  check_block("inv2 floor one zero", out, (const int32_t[]){8388607, 0, 0, 8388607}, 4);
  check("inv2 floor one zero exp", exponent, -86);
  check("inv2 floor one zero flag", flag, 1);

  // A floor far above full scale is held at 2^23 - 1
  flag = dn_inv2(0, 0, 0, 0, -512, 16, out, &exponent);
  check("inv2 floor full flag", flag, 1);
  check("inv2 floor full exp", exponent, 466);

  // Output exponent below the range flushes the block
  flag = dn_inv2(1 << 22, 0, 0, 1 << 22, 480, 16, out, &exponent);
  check_block("inv2 flush", out, (const int32_t[]){0, 0, 0, 0}, 4);
  check("inv2 flush exp", exponent, -512);
  check("inv2 flush flag", flag, 0);
}

static void test_mul2(void) {
  const int32_t x[8] = {1 << 22, 0, 0, 0, 0, 0, 1 << 22, 0};
  const int32_t y[8] = {1, 2, 3, 4, 5, 6, 7, 8};
  const int32_t one[8] = {1, 0, 0, 0, 0, 0, 0, 0};
  const int32_t zero[8] = {0};
  int32_t z[8];
  int exponent;

  printf("mul2\n");

  // Plain product
  dn_mul2(x, 0, 0, y, 3, 0, z, &exponent);
  check_block("mul2 plain", z, (const int32_t[]){1 << 19, 2 << 19, 3 << 19, 4 << 19, 5 << 19,
                                                 6 << 19, 7 << 19, 8 << 19}, 8);
  check("mul2 plain exp", exponent, 6);

  // Conjugate transpose
  dn_mul2(x, 0, 0, y, 3, 1, z, &exponent);
  check_block("mul2 herm", z, (const int32_t[]){1 << 19, -(2 << 19), 5 << 19, -(6 << 19),
                                                3 << 19, -(4 << 19), 7 << 19, -(8 << 19)}, 8);

  // Negation on either side
  dn_mul2(x, 0, 2, y, 3, 0, z, &exponent);
  check("mul2 neg re00", z[0], -(1 << 19));
  check("mul2 neg im11", z[7], -(8 << 19));
  dn_mul2(x, 0, 0, y, 3, 3, z, &exponent);
  check("mul2 neg herm re01", z[2], -(5 << 19));
  check("mul2 neg herm im01", z[3], 6 << 19);

  // Complex product (1+j)(1-j) = 2
  dn_mul2((const int32_t[]){1, 1, 0, 0, 0, 0, 0, 0}, 0, 0,
          (const int32_t[]){1, -1, 0, 0, 0, 0, 0, 0}, 0, 0, z, &exponent);
  check("mul2 cplx re", z[0], 1 << 22);
  check("mul2 cplx im", z[1], 0);
  check("mul2 cplx exp", exponent, -21);

  // Zero, flush and saturation
  dn_mul2(zero, 5, 0, y, 3, 0, z, &exponent);
  check("mul2 zero exp", exponent, -512);
  dn_mul2(one, -300, 0, one, -300, 0, z, &exponent);
  check("mul2 flush re", z[0], 0);
  check("mul2 flush exp", exponent, -512);
  dn_mul2(one, 300, 0, one, 300, 0, z, &exponent);
  check("mul2 sat re", z[0], 8388607);
  check("mul2 sat im", z[1], 0);
  check("mul2 sat exp", exponent, 511);
}

static void test_add2(void) {
  const int32_t half[8] = {1 << 22, 0, 0, 0, 0, 0, 0, 0};
  const int32_t one[8] = {1, 0, 0, 0, 0, 0, 0, 0};
  const int32_t three[8] = {3, 0, 0, 0, 0, 0, 0, 0};
  const int32_t zero[8] = {0};
  int32_t z[8];
  int exponent;

  printf("add2\n");

  // Aligned sum, third operand unused
  dn_add2(half, 0, 1, half, -1, 1, one, 100, 0, z, &exponent);
  check("add2 sum re", z[0], 3 << 21);
  check("add2 sum exp", exponent, 0);

  // Exact cancellation
  dn_add2(half, 0, 1, half, 0, -1, zero, 0, 0, z, &exponent);
  check("add2 cancel re", z[0], 0);
  check("add2 cancel exp", exponent, -512);

  // Small operand rounds away during alignment
  dn_add2(one, 30, 1, three, 0, 1, zero, 0, 0, z, &exponent);
  check("add2 align re", z[0], 1 << 22);
  check("add2 align exp", exponent, 8);

  // A zero block never sets the alignment
  dn_add2(zero, 500, 1, half, 0, -1, zero, 0, 0, z, &exponent);
  check("add2 zero align re", z[0], -(1 << 22));
  check("add2 zero align exp", exponent, 0);

  // Three operands
  dn_add2(half, 0, 1, half, 0, 1, half, 0, -1, z, &exponent);
  check("add2 three re", z[0], 1 << 22);
  check("add2 three exp", exponent, 0);
}

static void test_granule(void) {
  static int32_t h[512];
  static dn_granule_t g;
  int32_t y[64] = {0};
  int32_t out[2 * DN_NLAYER_LIMIT];

  printf("granule and equalize\n");

  // One layer, eight antennas, energy on antenna 0 only
  memset(h, 0, sizeof(h));
  h[0] = 16384;
  h[2] = 1000;
  dn_granule(8, 1, 1, 0xFC, 0, 16, h, &g);
  check("masked hexp", g.hexp, 15);
  check("masked flags", (long long)g.flags, DN_GFLAG_NEAR_SINGULAR);

  h[2] = 0;
  dn_granule(8, 1, 1, 0xFF, 1u << 20, 16, h, &g);
  check("granule hexp", g.hexp, 0);
  check("granule a00", g.a24[0][0][0], 4210688);
  check("granule pad", g.a24[1][1][0], 1 << 22);
  check("granule aexp", g.aexp, 6);
  check("granule sigma_m", g.sigma_m, 16384);
  check("granule inv00", g.inv_blk[0][0][0], 8355968);
  check("granule inv11", g.inv_blk[0][0][6], 8388607);
  check("granule inv exp", g.inv_bexp[0][0], -45);
  check("granule row exp", g.row_exp[0], -45);
  check("granule sinr", g.sinr[0], 0xC000);
  check("granule w00", g.w[0][0][0], 131071);
  check("granule w01", g.w[0][1][0], 0);
  check("granule wexp", g.wexp[0], -31);
  check("granule flags", (long long)g.flags, 0);

  // Symbol 1.5 - 1j at unit gain
  y[0] = 24576;
  y[1] = -16384;
  dn_equalize(8, 1, &g.w[0][0][0], g.wexp, 12, y, out);
  check("eq re", out[0], 6144);
  check("eq im", out[1], -4096);
  check("eq layer 1", out[2], 0);

  // Rounding tie away from zero
  {
    static int32_t w[2 * DN_NLAYER_LIMIT * DN_NANT_LIMIT];
    int wexp[DN_NLAYER_LIMIT] = {-17};
    w[0] = 65536;
    y[0] = 100;
    y[1] = -3;
    dn_equalize(1, 1, w, wexp, 0, y, out);
    check("eq tie re", out[0], 50);
    check("eq tie im", out[1], -2);
    wexp[0] = 0;
    dn_equalize(1, 1, w, wexp, 31, y, out);
    check("eq sat re", out[0], 32767);
    check("eq sat im", out[1], -32767);
  }

  check("granule bad", (long long)dn_granule(8, 2, 3, 0xFF, 100, 16, h, &g), DN_GFLAG_BAD_ARGS);
}

static void check_diagonal_inverse(const char *name, const dn_granule_t *g) {
  static const int32_t diagonal[8] = {8388607, 0, 0, 0, 0, 0, 8388607, 0};
  static const int32_t zero[8] = {0};
  char label[96];
  int blocks = g->psize / 2;

  for (int r = 0; r < 4; r++) {
    for (int c = 0; c < 4; c++) {
      int on = r == c && r < blocks;
      snprintf(label, sizeof(label), "%s blk %d%d", name, r, c);
      check_block(label, g->inv_blk[r][c], on ? diagonal : zero, 8);
      snprintf(label, sizeof(label), "%s bexp %d%d", name, r, c);
      check(label, g->inv_bexp[r][c], on ? -45 : -512);
    }
  }
}

// Eight antennas of a fixed channel, with layer copy a copy of layer 0
static void copied_layer_channel(int32_t *h, int layers, int copy) {
  for (int k = 0; k < 8; k++) {
    for (int l = 0; l < layers; l++) {
      int source = l == copy ? 0 : l;
      h[2 * (k * layers + l)] = (int32_t)(((k * 7 + source * 13) % 17) * 900 - 7000);
      h[2 * (k * layers + l) + 1] = (int32_t)(((k * 5 + source * 3) % 11) * 1100 - 5000);
    }
  }
}

static void test_programs(void) {
  static int32_t h[512];
  static dn_granule_t g;
  char label[96];

  printf("inverter programs\n");

  // Orthogonal layers of equal power give A24 = 2^22 I at every size
  for (int layers = 3; layers <= 8; layers++) {
    memset(h, 0, sizeof(h));
    for (int l = 0; l < layers; l++) {
      h[2 * (l * layers + l)] = 16384;
    }
    dn_granule(8, layers, layers, 0xFF, 0, 16, h, &g);
    snprintf(label, sizeof(label), "diag l%d", layers);
    check(label, g.psize, layers <= 4 ? 4 : 8);
    check_diagonal_inverse(label, &g);
    check("diag flags", (long long)g.flags, 0);
    for (int l = 0; l < layers; l++) {
      snprintf(label, sizeof(label), "diag l%d row %d", layers, l);
      check(label, g.row_exp[l], -45);
      check(label, g.inv[l][l][0], 8388607);
      check(label, g.w[l][l][0], g.w[0][0][0]);
      check(label, g.wexp[l], g.wexp[0]);
      check(label, g.sinr[l], 0xFFFF);
    }
    for (int l = layers; l < 8; l++) {
      check("diag unused wexp", g.wexp[l], 0);
      check("diag unused sinr", g.sinr[l], 0);
    }
  }

  // Two equal layers without noise hit the floor at P = 4 and P = 8
  for (int layers = 4; layers <= 8; layers += 4) {
    memset(h, 0, sizeof(h));
    copied_layer_channel(h, layers, 1);
    dn_granule(8, layers, layers, 0xFF, 0, 16, h, &g);
    snprintf(label, sizeof(label), "equal l%d flags", layers);
    check(label, (long long)g.flags, DN_GFLAG_NEAR_SINGULAR);
  }

  // Residual of full-rank granules with noise
  for (int layers = 3; layers <= 8; layers++) {
    unsigned state = 12345u + (unsigned)layers;
    double kappa;
    double residual;

    for (int e = 0; e < 2 * 8 * layers; e++) {
      state = state * 1103515245u + 12345u;
      h[e] = (int32_t)((state >> 16) % 8192) - 4096;
    }
    dn_granule(8, layers, layers, 0xFF, 4000, 16, h, &g);
    residual = dn_inverse_residual(layers, &g, &kappa);
    snprintf(label, sizeof(label), "residual l%d flags", layers);
    check(label, (long long)g.flags, 0);
    snprintf(label, sizeof(label), "residual l%d within kappa 2^-20 (%.3g, kappa %.3g)", layers,
             residual, kappa);
    check(label, kappa <= 1000 && residual <= kappa * 0x1p-20, 1);
  }

  // Residual of the identity is the rounding of 2^-45 (2^23 - 1)
  memset(h, 0, sizeof(h));
  for (int l = 0; l < 8; l++) {
    h[2 * (l * 8 + l)] = 16384;
  }
  {
    double kappa;
    double residual;
    dn_granule(8, 8, 8, 0xFF, 0, 16, h, &g);
    residual = dn_inverse_residual(8, &g, &kappa);
    check("identity kappa", (long long)(kappa * 1e6 + 0.5), 1000000);
    check("identity residual", residual == 0x1p-23, 1);
  }
}

// Block (r, c) of the padded a24, exponent 0
static void a24_block(const dn_granule_t *g, int r, int c, int32_t m[8]) {
  for (int e = 0; e < 4; e++) {
    m[2 * e] = g->a24[2 * r + e / 2][2 * c + e % 2][0];
    m[2 * e + 1] = g->a24[2 * r + e / 2][2 * c + e % 2][1];
  }
}

static void check_pivot(const char *name, const dn_pivot_t *pivot, const int32_t m[8],
                        int exponent) {
  char label[96];
  long long block_det = (long long)m[0] * m[6] - (long long)m[2] * m[2] - (long long)m[3] * m[3];

  snprintf(label, sizeof(label), "%s a", name);
  check(label, pivot->a, m[0]);
  snprintf(label, sizeof(label), "%s d", name);
  check(label, pivot->d, m[6]);
  snprintf(label, sizeof(label), "%s block det", name);
  check(label, pivot->block_det, block_det);
  snprintf(label, sizeof(label), "%s exponent", name);
  check(label, pivot->exponent, exponent);
}

static void test_pivots(void) {
  static int32_t h[512];
  static dn_granule_t g;
  static const int32_t unused[8] = {0};
  int32_t w11[8], w12[8], w22[8], c1[8] = {0}, c2[8], c3[8], c4[8], out[4];
  int e1, e2, e3, e4;
  char label[96];

  printf("inv2 blocks of the programs\n");

  // Layer 3 a copy of layer 0 without noise, so only the Schur complement is singular
  copied_layer_channel(h, 4, 3);
  dn_granule(8, 4, 4, 0xFF, 0, 16, h, &g);
  check("p4 inv2 count", g.inv2_count, 2);
  a24_block(&g, 0, 0, w11);
  a24_block(&g, 0, 1, w12);
  a24_block(&g, 1, 1, w22);
  check_pivot("p4 first", &g.inv2[0], w11, 0);

  // Rebuild the Schur complement c4 with the units alone
  dn_inv2(w11[0], w11[2], w11[3], w11[6], 0, 16, out, &e1);
  c1[0] = out[0];
  c1[2] = out[1];
  c1[3] = out[2];
  c1[4] = out[1];
  c1[5] = -out[2];
  c1[6] = out[3];
  dn_mul2(w12, 0, DN_OP_HERM, c1, e1, 0, c2, &e2);
  dn_mul2(c2, e2, 0, w12, 0, 0, c3, &e3);
  dn_add2(w22, 0, 1, c3, e3, -1, unused, DN_BEXP_MIN, 0, c4, &e4);
  check_pivot("p4 schur", &g.inv2[1], c4, e4);
  check("p4 schur flag", g.inv2[1].flag, 1);
  check("p4 granule flag", (long long)g.flags, DN_GFLAG_NEAR_SINGULAR);
  printf("p4 schur block: a %d d %d block det %lld det %lld\n", g.inv2[1].a, g.inv2[1].d,
         (long long)g.inv2[1].block_det, (long long)g.inv2[1].det);

  // P = 2 has one INV2, P = 8 four, the first on block 00 of a24
  dn_granule(8, 2, 2, 0xFF, 100, 16, h, &g);
  check("p2 inv2 count", g.inv2_count, 1);
  a24_block(&g, 0, 0, w11);
  check_pivot("p2 only", &g.inv2[0], w11, 0);
  copied_layer_channel(h, 8, 7);
  dn_granule(8, 8, 8, 0xFF, 0, 16, h, &g);
  check("p8 inv2 count", g.inv2_count, 4);
  a24_block(&g, 0, 0, w11);
  check_pivot("p8 first", &g.inv2[0], w11, 0);
  for (int i = 0; i < 4; i++) {
    snprintf(label, sizeof(label), "p8 inv2 %d det unraised", i);
    check(label, g.inv2[i].flag || g.inv2[i].det == g.inv2[i].block_det, 1);
  }
  check("p8 schur flag", g.inv2[3].flag, 1);
  check("p8 granule flag", (long long)g.flags, DN_GFLAG_NEAR_SINGULAR);
  printf("p8 schur block: a %d d %d block det %lld det %lld\n", g.inv2[3].a, g.inv2[3].d,
         (long long)g.inv2[3].block_det, (long long)g.inv2[3].det);
}

int main(void) {
  test_helpers();
  test_recip();
  test_inv2();
  test_mul2();
  test_add2();
  test_granule();
  test_programs();
  test_pivots();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

#endif
