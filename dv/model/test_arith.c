// Reference arithmetic self-test

// Testbench builds link every C file of this folder, so the program is only
// compiled when DN_TEST_MAIN is defined.
#ifdef DN_TEST_MAIN

#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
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

// Interference-rejection combining

static void test_rsqrt(void) {
  double worst = 0;
  double excess = 0;
  long above = 0;
  uint32_t largest = 0;
  uint64_t state = 0x9E3779B97F4A7C15ull;
  char label[96];

  printf("rsqrt\n");

  // Seed table against the double formula
  for (int i = DN_RSQRT_SEED_FIRST; i <= DN_RSQRT_SEED_LAST; i++) {
    double exact = floor(pow(2.0, 35) / sqrt((i + 0.5) * pow(2.0, 17)) + 0.5);
    snprintf(label, sizeof(label), "rsqrt seed %d", i);
    check(label, dn_rsqrt_seed(i), (long long)exact);
  }

  // Every mantissa at e = 0, which covers every seed index and every iteration input
  for (int64_t p = 1 << 22; p < (1 << 24); p++) {
    int e;
    uint32_t y = dn_rsqrt(p, &e);
    double exact = pow(2.0, 35) / sqrt((double)p);
    double error = fabs(y / exact - 1.0);
    worst = error > worst ? error : worst;
    above += y > exact;
    excess = fmax(excess, y - exact);
    largest = y > largest ? y : largest;
    if (e != 0) {
      check("rsqrt mantissa exponent", e, 0);
    }
  }
  check("rsqrt at most 2^24", largest <= (1u << 24), 1);

  // Random P over the whole range, through the exponent
  for (int n = 0; n < 200000; n++) {
    int64_t p;
    int e;
    uint32_t y;
    double value;
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    p = (int64_t)(state >> (64 - 21 - (int)(state % 26)));
    if (p < (1 << 21)) {
      p += 1 << 21;
    }
    y = dn_rsqrt(p, &e);
    value = ldexp((double)y, -35 - e) * sqrt((double)p);
    worst = fabs(value - 1.0) > worst ? fabs(value - 1.0) : worst;
  }
  printf("rsqrt worst relative error %.3g (2^%.2f), %ld of 2^23 mantissas above 2^35 / sqrt(pm) "
         "by at most %.2f, largest y %u\n",
         worst, log2(worst), above, excess, largest);
  check("rsqrt within 2^-21 of 1 / sqrt(P)", worst <= 0x1p-21, 1);

  // Both ends of the exponent range
  {
    int e;
    uint32_t y = dn_rsqrt(1 << 21, &e);
    check("rsqrt 2^21 exponent", e, -1);
    check("rsqrt 2^21 close", fabs(ldexp(y, -35 - e) * sqrt(0x1p21) - 1) <= 0x1p-21, 1);
    y = dn_rsqrt((1ll << 46) - 1, &e);
    check("rsqrt 2^46 - 1 exponent", e, 11);
  }
}

// Gaussian draws for the channel tests
typedef struct {
  uint64_t state;
} rng_t;

static double uniform(rng_t *rng) {
  rng->state ^= rng->state << 13;
  rng->state ^= rng->state >> 7;
  rng->state ^= rng->state << 17;
  return ((rng->state >> 11) + 0.5) * 0x1p-53;
}

static double complex normal(rng_t *rng, double power) {
  double radius = sqrt(-power * log(uniform(rng)));
  double angle = 6.283185307179586 * uniform(rng);
  return radius * cos(angle) + I * radius * sin(angle);
}

// Channel power of one layer per antenna, and the noise at 30 dB SNR
#define LAYER_POWER 524288.0
#define SNR_DB 30.0
#define RESIDUALS 96
#define OUT_SHIFT 12

typedef struct {
  int nant;
  uint32_t mask;
  int correlated;
  int interferers;
  double inr_db;
  int residuals;
  double noise;
  double complex root[DN_NANT_LIMIT][DN_NANT_LIMIT];
  double complex g[4][DN_NANT_LIMIT];
  uint32_t raw[DN_COV_WORDS];
} scene_t;

// Lower Cholesky root of the exponential correlation 0.7^|i - j|
static void correlation_root(scene_t *scene) {
  int n = scene->nant;
  double r[DN_NANT_LIMIT][DN_NANT_LIMIT];
  double l[DN_NANT_LIMIT][DN_NANT_LIMIT] = {{0}};

  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      r[i][j] = scene->correlated ? pow(0.7, abs(i - j)) : (i == j);
    }
  }
  for (int j = 0; j < n; j++) {
    double sum = r[j][j];
    for (int k = 0; k < j; k++) {
      sum -= l[j][k] * l[j][k];
    }
    l[j][j] = sqrt(sum);
    for (int i = j + 1; i < n; i++) {
      double t = r[i][j];
      for (int k = 0; k < j; k++) {
        t -= l[i][k] * l[j][k];
      }
      l[i][j] = t / l[j][j];
    }
  }
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      scene->root[i][j] = l[i][j];
    }
  }
}

// Spatial vector with the scene's correlation
static void draw_vector(rng_t *rng, const scene_t *scene, double power, double complex *out) {
  double complex white[DN_NANT_LIMIT];

  for (int k = 0; k < scene->nant; k++) {
    white[k] = normal(rng, power);
  }
  for (int i = 0; i < scene->nant; i++) {
    out[i] = 0;
    for (int k = 0; k <= i; k++) {
      out[i] += scene->root[i][k] * white[k];
    }
  }
}

// Interference plus noise at one RE
static void draw_disturbance(rng_t *rng, const scene_t *scene, double complex *out) {
  for (int k = 0; k < scene->nant; k++) {
    out[k] = normal(rng, scene->noise);
  }
  for (int i = 0; i < scene->interferers; i++) {
    double complex x = normal(rng, 1.0);
    for (int k = 0; k < scene->nant; k++) {
      out[k] += scene->g[i][k] * x;
    }
  }
}

static int32_t round16(double value) {
  double r = round(value);
  return (int32_t)(r > 32767 ? 32767 : (r < -32767 ? -32767 : r));
}

// Estimate R from the scene's residuals and pack it as a covariance entry D M D
static void make_entry(rng_t *rng, scene_t *scene) {
  static double complex r[DN_NANT_LIMIT][DN_NANT_LIMIT];
  int n = scene->nant;
  int d[DN_NANT_LIMIT];
  int entry = 0;

  memset(r, 0, sizeof(r));
  for (int t = 0; t < scene->residuals; t++) {
    double complex v[DN_NANT_LIMIT];
    draw_disturbance(rng, scene, v);
    for (int i = 0; i < n; i++) {
      for (int j = 0; j < n; j++) {
        r[i][j] += v[i] * conj(v[j]) / scene->residuals;
      }
    }
  }

  // Per-antenna exponent that puts the diagonal just inside 16 bits
  memset(scene->raw, 0, sizeof(scene->raw));
  for (int k = 0; k < n; k++) {
    d[k] = -16;
    while (d[k] < 15 && creal(r[k][k]) * pow(2.0, -2 * d[k]) > 32767) {
      d[k]++;
    }
    scene->raw[k / 2] |= (uint32_t)(d[k] & 0x1F) << (16 * (k % 2));
  }
  for (int i = 0; i < n; i++) {
    for (int j = i; j < n; j++) {
      double complex m = r[i][j] * pow(2.0, -(d[i] + d[j]));
      uint32_t re = (uint32_t)round16(creal(m)) & 0xFFFF;
      uint32_t im = (uint32_t)round16(i == j ? 0 : cimag(m)) & 0xFFFF;
      scene->raw[DN_COV_LANES + entry++] = re | (im << 16);
    }
  }
}

static void make_scene(rng_t *rng, scene_t *scene, int nant, uint32_t mask, int correlated,
                       int interferers, double inr_db, int residuals) {
  memset(scene, 0, sizeof(*scene));
  scene->nant = nant;
  scene->mask = mask;
  scene->correlated = correlated;
  scene->interferers = interferers;
  scene->inr_db = inr_db;
  scene->residuals = residuals;
  scene->noise = LAYER_POWER * pow(10.0, -SNR_DB / 10);
  correlation_root(scene);
  for (int i = 0; i < interferers; i++) {
    draw_vector(rng, scene, scene->noise * pow(10.0, inr_db / 10), scene->g[i]);
  }
  make_entry(rng, scene);
}

static uint32_t full_mask(int nant) { return nant == 32 ? 0xFFFFFFFFu : (1u << nant) - 1; }

// Largest |Vm| below the diagonal over the largest Vm diagonal
static double vm_spread(const dn_cov_t *cov) {
  double diagonal = 0;
  double below = 0;

  for (int i = 0; i < cov->nant; i++) {
    diagonal = fmax(diagonal, cov->v[i][i][0]);
    for (int j = 0; j < i; j++) {
      below = fmax(below, fmax(abs(cov->v[i][j][0]), abs(cov->v[i][j][1])));
    }
  }
  return below / diagonal;
}

static double worst_spread;

static void test_cov_exact(void) {
  static dn_cov_t cov;
  static uint32_t raw[DN_COV_WORDS];
  int entry = 0;

  printf("covariance entry and load\n");

  // Diagonal M = 2^14 I with exponents 0, 1, -2 and 0 over four antennas, noise 2^20
  memset(raw, 0, sizeof(raw));
  raw[0] = 0u | (1u << 16);
  raw[1] = 0x1Eu;
  for (int i = 0; i < 4; i++) {
    for (int j = i; j < 4; j++) {
      uint32_t off = i == 0 && j == 1 ? 0xFFFF0003u : 0;
      raw[DN_COV_LANES + entry++] = i == j ? 16384u | (0x1234u << 16) : off;
    }
  }
  check("cov beats 8", dn_cov_beats(8), 4);
  check("cov beats 32", dn_cov_beats(32), 34);
  dn_cov_invert(4, 0xF, 1u << 20, 16, raw, &cov);
  check("cov d1", cov.dexp[1], 1);
  check("cov d2", cov.dexp[2], -2);
  check("cov m01 re", cov.m[0][1][0], 3);
  check("cov m01 im", cov.m[0][1][1], -1);

  // um = 2 + 15 = 17 and bitlen(2^20) = 21, so u = 22 and c = 0
  check("cov c", cov.csh, 0);
  check("cov x00", cov.x[0][0][0], 16384 + (1 << 20));
  check("cov x11", cov.x[1][1][0], 65536 + (1 << 20));
  check("cov x22", cov.x[2][2][0], 1024 + (1 << 20));
  check("cov x11 im", cov.x[1][1][1], 0);
  check("cov x01 re", cov.x[0][1][0], 6);
  check("cov x01 im", cov.x[0][1][1], -2);
  check("cov x10 im", cov.x[1][0][1], 2);
  check("cov flags", cov.singular, 0);

  // Masked antenna 1 becomes the identity at full scale and leaves c alone
  dn_cov_invert(4, 0xD, 1u << 20, 16, raw, &cov);
  check("cov masked c", cov.csh, 0);
  check("cov masked x11", cov.x[1][1][0], 1 << 22);
  check("cov masked x01", cov.x[0][1][0], 0);
  check("cov masked q01", cov.q[0][1][0], 0);
  check("cov masked q12", cov.q[1][2][0], 0);

  // Noise alone sets u when every antenna is masked
  dn_cov_invert(4, 0, 5, 16, raw, &cov);
  check("cov all masked c", cov.csh, 3 + 1 - 22);

  // Identity at full scale: pivot 2^44, y = 2^24 - small, Q close to 2^-22 I
  memset(raw, 0, sizeof(raw));
  dn_cov_invert(4, 0, 0, 16, raw, &cov);
  check("cov identity pivot", cov.pivot[0], 1ll << 44);
  check("cov identity e", cov.rsqrt_exp[0], 11);
  check("cov identity l00 near 2^22", llabs((long long)cov.l[0][0][0] - (1 << 22)) <= 2, 1);
  check("cov identity q01", cov.q[0][1][0], 0);
  check("cov identity q00 = q33", cov.q[0][0][0], cov.q[3][3][0]);
  check("cov identity value",
        fabs(ldexp(cov.q[0][0][0], cov.qexp + cov.csh) * 0x1p22 - 1) < 1e-6, 1);

  // Bad arguments
  check("cov floor 0", (long long)dn_cov_invert(4, 0xF, 0, 0, raw, &cov), DN_GFLAG_BAD_ARGS);
  check("cov nant 33", (long long)dn_cov_invert(33, 0xF, 0, 16, raw, &cov), DN_GFLAG_BAD_ARGS);
}

// Residual bound on every unflagged group of kappa up to 1e4. stress draws INR from 20 to
// 50 dB, to reach the kappa limit, and there flagged and wider groups are only counted.
static void cov_residual_set(const char *name, int stress, rng_t *rng) {
  static const int sizes[4] = {8, 16, 24, 32};
  static scene_t scene;
  static dn_cov_t cov;
  char label[160];
  double worst_ratio = 0;
  double widest = 0;
  int bounded = 0;
  int flagged = 0;
  int indefinite = 0;
  int beyond = 0;

  for (int s = 0; s < 4; s++) {
    int nant = sizes[s];
    for (int correlated = 0; correlated < 2; correlated++) {
      for (int interferers = 1; interferers <= 4; interferers++) {
        for (int level = 0; level < 3; level++) {
          double inr = stress ? 20.0 + 10.0 * level + 10.0 * uniform(rng)
                              : (level == 2 ? 20.0 : 10.0 * level + 5.0 * uniform(rng));
          uint32_t mask = full_mask(nant);
          double kappa;
          double residual;
          if (level == 1 && interferers == 2) {
            mask &= ~0x0Au;
          }
          make_scene(rng, &scene, nant, mask, correlated, interferers, inr, RESIDUALS);
          dn_cov_invert(nant, mask, (uint32_t)lround(scene.noise), 16, scene.raw, &cov);
          residual = dn_cov_residual(&cov, &kappa);
          if (cov.singular) {
            flagged++;
            indefinite += isinf(kappa);
            if (!isinf(kappa)) {
              printf("  flagged with X positive definite: n%d i%d inr %.1f kappa %.3g floored %d "
                     "clamped %d\n",
                     nant, interferers, inr, kappa, cov.floored, cov.clamped);
            }
            continue;
          }
          if (kappa > 1e4) {
            beyond++;
            continue;
          }
          bounded++;
          widest = fmax(widest, kappa);
          worst_spread = fmax(worst_spread, vm_spread(&cov));
          worst_ratio = fmax(worst_ratio, residual / (kappa * 0x1p-14));
          snprintf(label, sizeof(label),
                   "%s residual n%d %s i%d inr %.1f: %.3g within kappa %.3g times 2^-14", name,
                   nant, correlated ? "corr" : "rayl", interferers, inr, residual, kappa);
          check(label, residual <= kappa * 0x1p-14, 1);
        }
      }
    }
  }
  printf("%s: %d groups bounded (kappa up to %.0f), %d flagged (%d with X not positive "
         "definite), %d above kappa 1e4, worst residual over kappa 2^-14 %.4f\n",
         name, bounded, widest, flagged, indefinite, beyond, worst_ratio);
  snprintf(label, sizeof(label), "%s flagged groups with X positive definite", name);
  check(label, flagged - indefinite, 0);
  if (!stress) {
    snprintf(label, sizeof(label), "%s groups flagged", name);
    check(label, flagged, 0);
    snprintf(label, sizeof(label), "%s groups beyond kappa 1e4", name);
    check(label, beyond, 0);
  }
}

static void test_cov_residual(void) {
  rng_t rng = {0x5DEECE66Dull};

  printf("covariance residual\n");
  cov_residual_set("INR to 20 dB", 0, &rng);
  cov_residual_set("INR 20 to 50 dB", 1, &rng);
}

static void test_cov_rank(void) {
  static scene_t scene;
  static dn_cov_t cov;
  static dn_granule_t g;
  static int32_t h[2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT];
  rng_t rng = {0x2545F4914F6CDD1Dull};
  char label[96];

  printf("rank-deficient covariance\n");

  for (int nant = 8; nant <= 32; nant += 8) {
    int finite = 1;
    make_scene(&rng, &scene, nant, full_mask(nant), 0, 2, 20.0, nant / 2);
    dn_cov_invert(nant, full_mask(nant), 0, 16, scene.raw, &cov);
    for (int i = 0; i < nant; i++) {
      for (int j = i; j < nant; j++) {
        finite &= abs(cov.q[i][j][0]) < (1 << 23) && abs(cov.q[i][j][1]) < (1 << 23);
      }
    }
    printf("rank n%d: floored %d, clamped %d, largest |Vm| below the diagonal over the largest "
           "diagonal %.1f\n",
           nant, cov.floored, cov.clamped, vm_spread(&cov));
    snprintf(label, sizeof(label), "rank n%d with %d residuals flagged", nant, nant / 2);
    check(label, cov.singular, 1);
    snprintf(label, sizeof(label), "rank n%d finite (floored %d, clamped %d, qexp %d)", nant,
             cov.floored, cov.clamped, cov.qexp);
    check(label, finite && cov.qexp >= -512 && cov.qexp < 512, 1);

    // A granule of the group carries the flag and keeps its weights inside their format
    for (int e = 0; e < 2 * nant * 4; e++) {
      h[e] = (int32_t)(uniform(&rng) * 16000) - 8000;
    }
    dn_granule_irc(nant, 4, 4, full_mask(nant), 16, h, cov.q, cov.qexp, cov.singular, 0, &g);
    finite = 1;
    for (int l = 0; l < 4; l++) {
      finite &= g.wexp[l] >= DN_WEXP_MIN && g.wexp[l] <= DN_WEXP_MAX;
      for (int k = 0; k < nant; k++) {
        finite &= abs(g.w[l][k][0]) < (1 << 17) && abs(g.w[l][k][1]) < (1 << 17);
      }
    }
    snprintf(label, sizeof(label), "rank n%d granule flagged and finite (uexp %d)", nant, g.uexp);
    check(label, (g.flags & DN_GFLAG_NEAR_SINGULAR) && finite, 1);
  }
}

static double sinr_value(uint32_t code) {
  int e = (int)(code >> 11);
  return e ? ldexp(2048 + (code & 0x7FF), e - 27) : 0.0;
}

static void test_irc_granule(void) {
  static scene_t scene;
  static dn_cov_t cov;
  static double rl[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  static dn_granule_t g;
  static dn_dgranule_t d;
  static int32_t h[2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT];
  static const int sizes[4] = {8, 16, 24, 32};
  rng_t rng = {0xC0FFEE123456789ull};
  double worst_error_db = -INFINITY;
  double worst_sinr_db = 0;
  double worst_sinr_all_db = 0;
  char label[128];
  int sinr_layers = 0;

  printf("IRC granule against double MMSE-IRC\n");

  for (int s = 0; s < 4; s++) {
    int nant = sizes[s];
    for (int layers = 1; layers <= 8; layers++) {
      double error = 0;
      double error_all = 0;
      long count = 0;
      long count_all = 0;
      int flagged = 0;
      int wide = 0;
      if (layers > nant) {
        continue;
      }
      for (int group = 0; group < 8; group++) {
        int interferers = 1 + group % 4;
        uint32_t mask = group == 3 ? full_mask(nant) & ~0x24u : full_mask(nant);
        uint32_t noise_var;
        make_scene(&rng, &scene, nant, mask, group / 4, interferers, 20.0 * uniform(&rng),
                   RESIDUALS);
        noise_var = (uint32_t)lround(scene.noise);
        dn_cov_invert(nant, mask, noise_var, 16, scene.raw, &cov);
        dn_dcov_loaded(nant, mask, noise_var, scene.raw, rl);
        if (!cov.singular) {
          worst_spread = fmax(worst_spread, vm_spread(&cov));
        }

        for (int granule = 0; granule < 2; granule++) {
          double complex hd[DN_NANT_LIMIT][DN_NLAYER_LIMIT];
          uint32_t flags;
          double kappa;
          int inside;

          // Estimate equal to the channel, rounded to 16 bits
          for (int l = 0; l < layers; l++) {
            double complex column[DN_NANT_LIMIT];
            draw_vector(&rng, &scene, LAYER_POWER, column);
            for (int k = 0; k < nant; k++) {
              hd[k][l] = column[k];
              h[2 * (k * layers + l)] = round16(creal(column[k]));
              h[2 * (k * layers + l) + 1] = round16(cimag(column[k]));
            }
          }
          flags = dn_granule_irc(nant, layers, layers, mask, 16, h, cov.q, cov.qexp,
                                 cov.singular, 0, &g);
          dn_dgranule_irc(nant, layers, layers, mask, rl, h, &d);
          dn_inverse_residual(layers, &g, &kappa);
          inside = kappa <= 1000.0;
          wide += !inside;
          if (flags) {
            flagged++;
          }

          // SINR of every layer within the range
          for (int l = 0; l < layers; l++) {
            double got = sinr_value(g.sinr[l]);
            double diff;
            if (!(d.sinr[l] > 0 && d.sinr[l] <= 1000.0)) {
              continue;
            }
            diff = got > 0 ? fabs(10 * log10(got / d.sinr[l])) : INFINITY;
            worst_sinr_all_db = fmax(worst_sinr_all_db, diff);
            if (inside) {
              worst_sinr_db = fmax(worst_sinr_db, diff);
              sinr_layers++;
            }
          }

          // Equalize QPSK REs with both weight sets
          for (int re = 0; re < 12; re++) {
            double complex symbol[DN_NLAYER_LIMIT];
            double complex sample[DN_NANT_LIMIT];
            int32_t y[2 * DN_NANT_LIMIT];
            int32_t out[2 * DN_NLAYER_LIMIT];
            double reference[DN_NLAYER_LIMIT][2];
            draw_disturbance(&rng, &scene, sample);
            for (int l = 0; l < layers; l++) {
              symbol[l] = ((uniform(&rng) < 0.5 ? 1 : -1) + I * (uniform(&rng) < 0.5 ? 1 : -1)) /
                          sqrt(2.0);
              for (int k = 0; k < nant; k++) {
                sample[k] += hd[k][l] * symbol[l];
              }
            }
            for (int k = 0; k < nant; k++) {
              y[2 * k] = round16(creal(sample[k]));
              y[2 * k + 1] = round16(cimag(sample[k]));
            }
            dn_equalize(nant, layers, &g.w[0][0][0], g.wexp, OUT_SHIFT, y, out);
            dn_dequalize(nant, layers, &d, y, reference);
            for (int l = 0; l < layers; l++) {
              double er = ldexp(out[2 * l], -OUT_SHIFT) - reference[l][0];
              double ei = ldexp(out[2 * l + 1], -OUT_SHIFT) - reference[l][1];
              error_all += er * er + ei * ei;
              count_all++;
              error += inside ? er * er + ei * ei : 0;
              count += inside;
            }
          }
        }
      }
      error = count ? 10 * log10(error / count) : -INFINITY;
      error_all = 10 * log10(error_all / count_all);
      worst_error_db = fmax(worst_error_db, error);
      printf("irc n%d l%d: equalized error %.1f dB over %d granules with Gram kappa up to 1000, "
             "%.1f dB over all 16, %d flagged\n",
             nant, layers, error, 16 - wide, error_all, flagged);
      snprintf(label, sizeof(label), "irc n%d l%d equalized error %.1f dB at most -40 dB", nant,
               layers, error);
      check(label, error <= -40.0, 1);
      snprintf(label, sizeof(label), "irc n%d l%d flagged granules", nant, layers);
      check(label, flagged, 0);
    }
  }
  printf("IRC granule, Gram kappa up to 1000: worst equalized error %.1f dB, worst SINR error "
         "%.3f dB over %d layers (%.3f dB over every granule)\n",
         worst_error_db, worst_sinr_db, sinr_layers, worst_sinr_all_db);
  check("irc SINR within 0.3 dB", worst_sinr_db <= 0.3, 1);
}

static void test_irc_missing(void) {
  static scene_t scene;
  static dn_cov_t cov;
  static dn_granule_t g;
  static int32_t h[2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT];
  rng_t rng = {0x1234567ull};
  int zero = 1;

  printf("IRC granule of a missing and of a flagged group\n");

  for (int e = 0; e < 2 * 8 * 4; e++) {
    h[e] = (int32_t)(uniform(&rng) * 8000) - 4000;
  }
  make_scene(&rng, &scene, 8, 0xFF, 0, 1, 10.0, RESIDUALS);
  dn_cov_invert(8, 0xFF, (uint32_t)lround(scene.noise), 16, scene.raw, &cov);

  check("missing flags", (long long)dn_granule_irc(8, 4, 4, 0xFF, 16, h, cov.q, cov.qexp, 0, 1, &g),
        DN_GFLAG_COV_MISSING);
  check("missing uexp", g.uexp, 0);
  check("missing sb", g.sb, 0);
  for (int l = 0; l < 8; l++) {
    zero &= g.sinr[l] == 0 && g.wexp[l] == 0;
    for (int k = 0; k < 8; k++) {
      zero &= g.bm[k][l][0] == 0 && g.bm[k][l][1] == 0 && g.w[l][k][0] == 0 && g.w[l][k][1] == 0;
    }
  }
  check("missing zero", zero, 1);
  check("missing one_m", g.sigma_m, 1 << 22);

  // A flagged group marks the granule near-singular, missing wins over it
  check("singular group flags",
        (long long)dn_granule_irc(8, 4, 4, 0xFF, 16, h, cov.q, cov.qexp, 1, 0, &g),
        DN_GFLAG_NEAR_SINGULAR);
  check("singular and missing flags",
        (long long)dn_granule_irc(8, 4, 4, 0xFF, 16, h, cov.q, cov.qexp, 1, 1, &g),
        DN_GFLAG_COV_MISSING);

  // Whitened rows of a masked antenna are zero
  dn_cov_invert(8, 0xF7, (uint32_t)lround(scene.noise), 16, scene.raw, &cov);
  dn_granule_irc(8, 4, 4, 0xF7, 16, h, cov.q, cov.qexp, 0, 0, &g);
  zero = 1;
  for (int l = 0; l < 4; l++) {
    zero &= g.bm[3][l][0] == 0 && g.bm[3][l][1] == 0 && g.w[l][3][0] == 0 && g.w[l][3][1] == 0;
  }
  check("masked antenna bm and w zero", zero, 1);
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
  test_rsqrt();
  test_cov_exact();
  test_cov_residual();
  test_cov_rank();
  test_irc_granule();
  test_irc_missing();
  printf("unflagged groups: largest |Vm| below the diagonal over the largest Vm diagonal %.3f "
         "(headroom 16)\n",
         worst_spread);
  check("Vm within four bits of headroom", worst_spread < 16.0, 1);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

#endif
