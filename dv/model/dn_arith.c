// Dunite-MMSE reference arithmetic

#include "dn_arith.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define FULL_SCALE_24 ((1 << 23) - 1)

// Values in this model stay far below this bound, so larger shifts saturate.
#define WIDE_LIMIT_BITS 120

static dn_wide_t wide_abs(dn_wide_t x) { return x < 0 ? -x : x; }

int dn_bitlen(dn_wide_t v) {
  __extension__ typedef unsigned __int128 wide_bits_t;
  wide_bits_t u = (wide_bits_t)v;
  uint64_t high = (uint64_t)(u >> 64);
  uint64_t low = (uint64_t)u;

  if (high) {
    return 128 - __builtin_clzll(high);
  }
  if (low) {
    return 64 - __builtin_clzll(low);
  }
  return 0;
}

dn_wide_t dn_rhaz(dn_wide_t x, int k) {
  dn_wide_t magnitude = wide_abs(x);

  if (magnitude >> WIDE_LIMIT_BITS) {
    fprintf(stderr, "dn_rhaz: operand out of range\n");
    abort();
  }

  // Left shift, saturating far above every format
  if (k <= 0) {
    if (magnitude == 0) {
      return 0;
    }
    if (dn_bitlen(magnitude) - k > WIDE_LIMIT_BITS) {
      magnitude = (dn_wide_t)1 << WIDE_LIMIT_BITS;
    } else {
      magnitude <<= -k;
    }
    return x < 0 ? -magnitude : magnitude;
  }

  // Round half away from zero
  if (k > WIDE_LIMIT_BITS + 1) {
    return 0;
  }
  magnitude = (magnitude + ((dn_wide_t)1 << (k - 1))) >> k;
  return x < 0 ? -magnitude : magnitude;
}

dn_wide_t dn_trunc(dn_wide_t x, int k) {
  if (k <= 0) {
    return dn_rhaz(x, k);
  }
  if (k > WIDE_LIMIT_BITS) {
    return 0;
  }
  return x >> k;
}

dn_wide_t dn_sat(dn_wide_t x, int width) {
  dn_wide_t limit = ((dn_wide_t)1 << (width - 1)) - 1;

  if (x > limit) {
    return limit;
  }
  if (x < -limit) {
    return -limit;
  }
  return x;
}

int dn_sext(int64_t x, int width) {
  uint64_t mask = (1ull << width) - 1;
  uint64_t sign = 1ull << (width - 1);
  uint64_t field = (uint64_t)x & mask;

  return (int)(int64_t)((field ^ sign) - sign);
}

int dn_rsb16(int x) {
  int value = dn_sext(x, 16);

  if (value < 0) {
    value = ~value;
  }
  return 15 - dn_bitlen(value);
}

int dn_blocknorm(dn_wide_t *values, int count, int width) {
  dn_wide_t largest = 0;
  int shift;

  for (int i = 0; i < count; i++) {
    if (wide_abs(values[i]) > largest) {
      largest = wide_abs(values[i]);
    }
  }
  if (largest == 0) {
    return 0;
  }

  shift = dn_bitlen(largest) - (width - 1);
  for (int i = 0; i < count; i++) {
    values[i] = dn_sat(dn_rhaz(values[i], shift), width);
  }
  return shift;
}

// Reciprocal

uint32_t dn_recip_seed(int index) {
  // floor(2^24 / (1 + (i + 0.5) / 64) + 0.5) in integers: 2^31 / (129 + 2i), rounded
  uint64_t divisor = 129 + 2 * (uint64_t)(index & (DN_RECIP_SEEDS - 1));

  return (uint32_t)(((1ull << 32) + divisor) / (2 * divisor));
}

uint32_t dn_recip(uint32_t x) {
  uint64_t mantissa = x & 0xFFFFFFu;
  uint64_t y = dn_recip_seed((int)((mantissa >> 17) & 63));

  for (int iteration = 0; iteration < 2; iteration++) {
    uint64_t p = (mantissa * y) >> 23;
    uint64_t e = (1ull << 25) - p;
    y = (y * e) >> 24;
  }
  return (uint32_t)y;
}

// INV2

static int clamp_block(int32_t *values, int count, int exponent) {
  if (exponent < DN_BEXP_MIN + 1) {
    memset(values, 0, count * sizeof(values[0]));
    return DN_BEXP_MIN;
  }

  // Saturate to full scale, keeping the sign of every nonzero component
  if (exponent > DN_BEXP_MAX) {
    for (int i = 0; i < count; i++) {
      values[i] = values[i] > 0 ? FULL_SCALE_24 : (values[i] < 0 ? -FULL_SCALE_24 : 0);
    }
    return DN_BEXP_MAX;
  }
  return exponent;
}

static int inv2_core(int32_t a, int32_t b_re, int32_t b_im, int32_t d, int exponent,
                     uint32_t floor_reg, int32_t out[4], int *out_exponent, dn_pivot_t *pivot) {
  dn_wide_t floor_mant = dn_rhaz(floor_reg, exponent);
  dn_wide_t a_floored;
  dn_wide_t d_floored;
  dn_wide_t det;
  dn_wide_t det_norm;
  dn_wide_t products[4];
  uint32_t r;
  int flag = 0;
  int k;
  int shift;

  // Floor mantissa at this exponent
  if (floor_mant > FULL_SCALE_24) {
    floor_mant = FULL_SCALE_24;
  }
  if (floor_mant < 1) {
    floor_mant = 1;
  }

  // Floor the pivots
  a_floored = a < floor_mant ? floor_mant : a;
  d_floored = d < floor_mant ? floor_mant : d;
  if (a < floor_mant || d < floor_mant) {
    flag = 1;
  }

  // Floor the determinant
  det = a_floored * d_floored - ((dn_wide_t)b_re * b_re + (dn_wide_t)b_im * b_im);
  if (pivot) {
    pivot->a = a;
    pivot->d = d;
    pivot->block_det =
        (int64_t)((dn_wide_t)a * d - ((dn_wide_t)b_re * b_re + (dn_wide_t)b_im * b_im));
    pivot->det = (int64_t)det;
    pivot->exponent = exponent;
  }
  if (det < floor_mant << 23) {
    det = floor_mant << 23;
    flag = 1;
  }
  if (pivot) {
    pivot->flag = flag;
  }

  // Normalize and take the reciprocal
  k = dn_bitlen(det) - 24;
  det_norm = dn_trunc(det, k);
  r = dn_recip((uint32_t)det_norm);

  // Scale the adjugate
  products[0] = d_floored * r;
  products[1] = -(dn_wide_t)b_re * r;
  products[2] = -(dn_wide_t)b_im * r;
  products[3] = a_floored * r;
  shift = dn_blocknorm(products, 4, DN_MANT_W);

  for (int i = 0; i < 4; i++) {
    out[i] = (int32_t)products[i];
  }
  *out_exponent = clamp_block(out, 4, -47 - k - exponent + shift);
  return flag;
}

int dn_inv2(int32_t a, int32_t b_re, int32_t b_im, int32_t d, int exponent,
            uint32_t floor_reg, int32_t out[4], int *out_exponent) {
  return inv2_core(a, b_re, b_im, d, exponent, floor_reg, out, out_exponent, NULL);
}

// MUL2 and ADD2

static void block_finish(dn_wide_t wide[8], int base_exponent, int32_t z[8], int *z_exp) {
  int shift = dn_blocknorm(wide, 8, DN_MANT_W);
  int any = 0;

  for (int i = 0; i < 8; i++) {
    z[i] = (int32_t)wide[i];
    any |= z[i] != 0;
  }
  *z_exp = any ? clamp_block(z, 8, base_exponent + shift) : DN_BEXP_MIN;
}

static void block_entry(const int32_t m[8], int op, int i, int j, dn_wide_t *re, dn_wide_t *im) {
  if (op & 1) {
    *re = m[2 * (j * 2 + i)];
    *im = -(dn_wide_t)m[2 * (j * 2 + i) + 1];
  } else {
    *re = m[2 * (i * 2 + j)];
    *im = m[2 * (i * 2 + j) + 1];
  }
  if (op & 2) {
    *re = -*re;
    *im = -*im;
  }
}

void dn_mul2(const int32_t x[8], int x_exp, int x_op, const int32_t y[8], int y_exp,
             int y_op, int32_t z[8], int *z_exp) {
  dn_wide_t wide[8];

  for (int i = 0; i < 2; i++) {
    for (int j = 0; j < 2; j++) {
      dn_wide_t sum_re = 0;
      dn_wide_t sum_im = 0;

      for (int m = 0; m < 2; m++) {
        dn_wide_t xr, xi, yr, yi;
        block_entry(x, x_op, i, m, &xr, &xi);
        block_entry(y, y_op, m, j, &yr, &yi);
        sum_re += xr * yr - xi * yi;
        sum_im += xr * yi + xi * yr;
      }
      wide[2 * (i * 2 + j)] = sum_re;
      wide[2 * (i * 2 + j) + 1] = sum_im;
    }
  }
  block_finish(wide, x_exp + y_exp, z, z_exp);
}

static int block_is_zero(const int32_t m[8]) {
  for (int i = 0; i < 8; i++) {
    if (m[i]) {
      return 0;
    }
  }
  return 1;
}

void dn_add2(const int32_t x[8], int x_exp, int x_sign, const int32_t y[8], int y_exp,
             int y_sign, const int32_t w[8], int w_exp, int w_sign, int32_t z[8],
             int *z_exp) {
  const int32_t *operand[3] = {x, y, w};
  int exponent[3] = {x_exp, y_exp, w_exp};
  int sign[3] = {x_sign, y_sign, w_sign};
  dn_wide_t wide[8] = {0};
  int largest = 0;
  int used = 0;

  // Pick the alignment exponent
  for (int n = 0; n < 3; n++) {
    sign[n] = sign[n] > 0 ? 1 : (sign[n] < 0 ? -1 : 0);
    if (sign[n] && !block_is_zero(operand[n])) {
      if (!used || exponent[n] > largest) {
        largest = exponent[n];
      }
      used = 1;
    }
  }
  if (!used) {
    memset(z, 0, 8 * sizeof(z[0]));
    *z_exp = DN_BEXP_MIN;
    return;
  }

  // Align and sum
  for (int n = 0; n < 3; n++) {
    if (!sign[n] || block_is_zero(operand[n])) {
      continue;
    }
    for (int i = 0; i < 8; i++) {
      dn_wide_t aligned = dn_rhaz((dn_wide_t)operand[n][i] << 24, largest - exponent[n]);
      wide[i] += sign[n] * aligned;
    }
  }
  block_finish(wide, largest - 24, z, z_exp);
}

// Granule

static int psize_of(int layers) {
  if (layers <= 2) {
    return 2;
  }
  return layers <= 4 ? 4 : 8;
}

static int granule_args_ok(int nant, int nlayer, int layers) {
  return nant >= 1 && nant <= DN_NANT_LIMIT && nlayer >= 1 && nlayer <= DN_NLAYER_LIMIT &&
         layers >= 1 && layers <= nlayer;
}

static void normalize_positive(dn_wide_t value, int exponent, uint32_t *mantissa, int *scale) {
  int length = dn_bitlen(value);

  *mantissa = (uint32_t)dn_trunc(value, length - 24);
  *scale = exponent + length - 24 + 23;
}

static uint32_t sinr_encode(uint32_t gain, int gain_scale, uint32_t complement_recip,
                            int complement_scale) {
  dn_wide_t ps = (dn_wide_t)gain * complement_recip;
  int q = dn_bitlen(ps);
  dn_wide_t mm = dn_rhaz(ps, q - 12);
  int e;

  if (mm == (1 << 12)) {
    mm = 1 << 11;
    q++;
  }
  e = q - 1 + gain_scale - complement_scale - 47 + 16;
  if (e <= 0) {
    return 0;
  }
  if (e >= 32) {
    return 0xFFFF;
  }
  return ((uint32_t)e << 11) | (uint32_t)(mm - (1 << 11));
}

// Inverter programs

typedef struct {
  int32_t m[8];
  int e;
} block_t;

static block_t mul(const block_t *x, int x_op, const block_t *y, int y_op) {
  block_t z;

  dn_mul2(x->m, x->e, x_op, y->m, y->e, y_op, z.m, &z.e);
  return z;
}

static block_t add(const block_t *x, int x_sign, const block_t *y, int y_sign, const block_t *w,
                   int w_sign) {
  static const block_t unused = {{0}, DN_BEXP_MIN};
  block_t z;

  if (!w) {
    w = &unused;
  }
  dn_add2(x->m, x->e, x_sign, y->m, y->e, y_sign, w->m, w->e, w_sign, z.m, &z.e);
  return z;
}

static int inv2_block(const block_t *x, uint32_t det_floor, block_t *z, dn_granule_t *g) {
  int32_t out[4];
  dn_pivot_t *pivot = g->inv2_count < DN_INV2_LIMIT ? &g->inv2[g->inv2_count++] : NULL;
  int flag = inv2_core(x->m[0], x->m[2], x->m[3], x->m[6], x->e, det_floor, out, &z->e, pivot);

  z->m[0] = out[0];
  z->m[1] = 0;
  z->m[2] = out[1];
  z->m[3] = out[2];
  z->m[4] = out[1];
  z->m[5] = -out[2];
  z->m[6] = out[3];
  z->m[7] = 0;
  return flag;
}

// Blocks 00, 01 and 11 of the inverse of [[w11, w12], [w12^H, w22]]
static int chain4(const block_t *w11, const block_t *w12, const block_t *w22, uint32_t det_floor,
                  block_t inverse[3], dn_granule_t *g) {
  block_t c1, c2, c3, c4, c5, m6, c7;
  int flag;

  flag = inv2_block(w11, det_floor, &c1, g);
  c2 = mul(w12, DN_OP_HERM, &c1, 0);
  c3 = mul(&c2, 0, w12, 0);
  c4 = add(w22, 1, &c3, -1, NULL, 0);
  flag |= inv2_block(&c4, det_floor, &c5, g);
  m6 = mul(&c2, DN_OP_HERM, &c5, DN_OP_NEG);
  c7 = mul(&m6, 0, &c2, 0);

  inverse[0] = add(&c1, 1, &c7, -1, NULL, 0);
  inverse[1] = m6;
  inverse[2] = c5;
  return flag;
}

// Sum of two products, each with its own sign, plus an optional third term
static block_t dot2(int sign, const block_t *x0, int x0_op, const block_t *y0, int y0_op,
                    const block_t *x1, int x1_op, const block_t *y1, int y1_op,
                    const block_t *w) {
  block_t p0 = mul(x0, x0_op, y0, y0_op);
  block_t p1 = mul(x1, x1_op, y1, y1_op);

  return add(&p0, sign, &p1, sign, w, w ? 1 : 0);
}

static int invert8(block_t a[4][4], uint32_t det_floor, block_t out[4][4], dn_granule_t *g) {
  enum { H = DN_OP_HERM };
  block_t c1[3], c5[3], c2[2][2], c4_00, c4_01, c4_11, n6[2][2];
  int flag;

  // C1 = W11^-1
  flag = chain4(&a[0][0], &a[0][1], &a[1][1], det_floor, c1, g);

  // C2 = W12^H C1, with C1[1][0] = C1[0][1]^H
  c2[0][0] = dot2(1, &a[0][2], H, &c1[0], 0, &a[1][2], H, &c1[1], H, NULL);
  c2[0][1] = dot2(1, &a[0][2], H, &c1[1], 0, &a[1][2], H, &c1[2], 0, NULL);
  c2[1][0] = dot2(1, &a[0][3], H, &c1[0], 0, &a[1][3], H, &c1[1], H, NULL);
  c2[1][1] = dot2(1, &a[0][3], H, &c1[1], 0, &a[1][3], H, &c1[2], 0, NULL);

  // C4 = W22 - C2 W12
  c4_00 = dot2(-1, &c2[0][0], 0, &a[0][2], 0, &c2[0][1], 0, &a[1][2], 0, &a[2][2]);
  c4_01 = dot2(-1, &c2[0][0], 0, &a[0][3], 0, &c2[0][1], 0, &a[1][3], 0, &a[2][3]);
  c4_11 = dot2(-1, &c2[1][0], 0, &a[0][3], 0, &c2[1][1], 0, &a[1][3], 0, &a[3][3]);

  // C5 = C4^-1
  flag |= chain4(&c4_00, &c4_01, &c4_11, det_floor, c5, g);

  // N6 = -C2^H C5
  n6[0][0] = dot2(-1, &c2[0][0], H, &c5[0], 0, &c2[1][0], H, &c5[1], H, NULL);
  n6[0][1] = dot2(-1, &c2[0][0], H, &c5[1], 0, &c2[1][0], H, &c5[2], 0, NULL);
  n6[1][0] = dot2(-1, &c2[0][1], H, &c5[0], 0, &c2[1][1], H, &c5[1], H, NULL);
  n6[1][1] = dot2(-1, &c2[0][1], H, &c5[1], 0, &c2[1][1], H, &c5[2], 0, NULL);

  // C8 = C1 - N6 C2
  out[0][0] = dot2(-1, &n6[0][0], 0, &c2[0][0], 0, &n6[0][1], 0, &c2[1][0], 0, &c1[0]);
  out[0][1] = dot2(-1, &n6[0][0], 0, &c2[0][1], 0, &n6[0][1], 0, &c2[1][1], 0, &c1[1]);
  out[1][1] = dot2(-1, &n6[1][0], 0, &c2[0][1], 0, &n6[1][1], 0, &c2[1][1], 0, &c1[2]);

  // Place N6 and C5
  for (int i = 0; i < 2; i++) {
    for (int j = 0; j < 2; j++) {
      out[i][2 + j] = n6[i][j];
    }
  }
  out[2][2] = c5[0];
  out[2][3] = c5[1];
  out[3][3] = c5[2];
  return flag;
}

uint32_t dn_invert(dn_granule_t *g, uint32_t det_floor) {
  block_t a[4][4];
  block_t out[4][4];
  int blocks = g->psize / 2;
  int flag = 0;

  // Split the padded matrix into blocks of exponent 0
  for (int r = 0; r < blocks; r++) {
    for (int c = 0; c < blocks; c++) {
      for (int e = 0; e < 4; e++) {
        a[r][c].m[2 * e] = g->a24[2 * r + e / 2][2 * c + e % 2][0];
        a[r][c].m[2 * e + 1] = g->a24[2 * r + e / 2][2 * c + e % 2][1];
      }
      a[r][c].e = 0;
    }
  }

  // Run the program of this size
  for (int r = 0; r < 4; r++) {
    for (int c = 0; c < 4; c++) {
      memset(out[r][c].m, 0, sizeof(out[r][c].m));
      out[r][c].e = DN_BEXP_MIN;
    }
  }
  g->inv2_count = 0;
  if (g->psize == 2) {
    flag = inv2_block(&a[0][0], det_floor, &out[0][0], g);
  } else if (g->psize == 4) {
    block_t inverse[3];
    flag = chain4(&a[0][0], &a[0][1], &a[1][1], det_floor, inverse, g);
    out[0][0] = inverse[0];
    out[0][1] = inverse[1];
    out[1][1] = inverse[2];
  } else {
    flag = invert8(a, det_floor, out, g);
  }

  // Keep the upper blocks only
  for (int r = 0; r < 4; r++) {
    for (int c = 0; c < 4; c++) {
      int upper = r <= c && c < blocks;
      for (int e = 0; e < 8; e++) {
        g->inv_blk[r][c][e] = upper ? out[r][c].m[e] : 0;
      }
      g->inv_bexp[r][c] = upper ? out[r][c].e : DN_BEXP_MIN;
    }
  }
  return flag ? DN_GFLAG_NEAR_SINGULAR : 0;
}

// Filter

// A diagonal block counts as zero when the entries the filter reads are zero
static int read_entries_zero(const int32_t m[8], int diagonal) {
  if (diagonal) {
    return m[0] == 0 && m[2] == 0 && m[3] == 0 && m[6] == 0;
  }
  return block_is_zero(m);
}

static void assemble_rows(int layers, dn_granule_t *g) {
  memset(g->inv, 0, sizeof(g->inv));

  for (int l = 0; l < layers; l++) {
    int r = l / 2;
    int row_exp = DN_BEXP_MIN;
    int any = 0;

    // Pick the row exponent
    for (int c = 0; 2 * c < layers; c++) {
      int lo = r < c ? r : c;
      int hi = r < c ? c : r;
      if (read_entries_zero(g->inv_blk[lo][hi], lo == hi)) {
        continue;
      }
      if (!any || g->inv_bexp[lo][hi] > row_exp) {
        row_exp = g->inv_bexp[lo][hi];
      }
      any = 1;
    }
    g->row_exp[l] = any ? row_exp : DN_BEXP_MIN;
    if (!any) {
      continue;
    }

    // Align every used entry of the row
    for (int j = 0; j < layers; j++) {
      int i0 = l < j ? l : j;
      int j0 = l < j ? j : l;
      const int32_t *blk = g->inv_blk[i0 / 2][j0 / 2];
      int shift = row_exp - g->inv_bexp[i0 / 2][j0 / 2];
      int e = 2 * ((i0 % 2) * 2 + j0 % 2);
      dn_wide_t re = blk[e];
      dn_wide_t im = i0 == j0 ? 0 : (l <= j ? blk[e + 1] : -blk[e + 1]);

      if (read_entries_zero(blk, i0 / 2 == j0 / 2)) {
        continue;
      }
      g->inv[l][j][0] = (int32_t)dn_rhaz(re, shift);
      g->inv[l][j][1] = (int32_t)dn_rhaz(im, shift);
    }
  }
}

// An IRC filter reads bm in place of hn and takes the gain from the complement
static uint32_t filter_core(int nant, int layers, dn_granule_t *g, int irc) {
  uint32_t flags = 0;
  const int32_t(*source)[DN_NLAYER_LIMIT][2] = irc ? g->bm : g->hn;

  memset(g->w, 0, sizeof(g->w));
  memset(g->wexp, 0, sizeof(g->wexp));
  memset(g->sinr, 0, sizeof(g->sinr));
  memset(g->row_exp, 0, sizeof(g->row_exp));
  assemble_rows(layers, g);

  for (int l = 0; l < layers; l++) {
    dn_wide_t row[2 * DN_NANT_LIMIT];
    dn_wide_t weights[2 * DN_NANT_LIMIT];
    dn_wide_t gain_wide = 0;
    dn_wide_t complement_wide;
    uint32_t gain, complement;
    int gain_scale, complement_scale;
    int row_shift, weight_shift;
    int gain_exp = 0;
    uint32_t gain_recip, complement_recip;
    int row_exp = g->row_exp[l];
    int any = 0;

    // Filter row
    for (int k = 0; k < nant; k++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      for (int j = 0; j < layers; j++) {
        dn_wide_t mr = g->inv[l][j][0];
        dn_wide_t mi = g->inv[l][j][1];
        dn_wide_t hr = source[k][j][0];
        dn_wide_t hi = source[k][j][1];
        re += mr * hr + mi * hi;
        im += mi * hr - mr * hi;
      }
      row[2 * k] = re;
      row[2 * k + 1] = im;
    }
    row_shift = dn_blocknorm(row, 2 * nant, DN_MANT_W);

    // Gain and complement
    complement_wide = (dn_wide_t)g->sigma_m * g->inv[l][l][0];
    if (!irc) {
      for (int k = 0; k < nant; k++) {
        gain_wide += row[2 * k] * g->hn[k][l][0] - row[2 * k + 1] * g->hn[k][l][1];
      }
      gain_exp = row_shift + row_exp - g->aexp;
    }

    if (complement_wide <= 0) {
      complement = 1u << 23;
      complement_scale = -24;
    } else {
      normalize_positive(complement_wide, row_exp, &complement, &complement_scale);
      if (complement_scale < -24) {
        complement = 1u << 23;
        complement_scale = -24;
      } else if (complement_scale >= 0) {
        complement = 1u << 23;
        complement_scale = 0;
      }
    }

    // IRC gain 1 - complement, in units of 2^-47
    if (irc) {
      gain_wide = ((dn_wide_t)1 << 47) - ((dn_wide_t)complement << (complement_scale + 24));
      gain_exp = -47;
    }

    if (gain_wide <= 0) {
      gain = 1u << 23;
      gain_scale = -16;
      flags |= DN_GFLAG_NEAR_SINGULAR;
    } else {
      normalize_positive(gain_wide, gain_exp, &gain, &gain_scale);
      if (gain_scale < -16) {
        gain = 1u << 23;
        gain_scale = -16;
        flags |= DN_GFLAG_NEAR_SINGULAR;
      }
    }

    gain_recip = dn_recip(gain);
    complement_recip = dn_recip(complement);
    g->sinr[l] = sinr_encode(gain, gain_scale, complement_recip, complement_scale);

    // Unbiased weights
    for (int k = 0; k < 2 * nant; k++) {
      weights[k] = row[k] * gain_recip;
      any |= weights[k] != 0;
    }
    weight_shift = dn_blocknorm(weights, 2 * nant, DN_WGT_W);
    for (int k = 0; k < nant; k++) {
      g->w[l][k][0] = (int32_t)weights[2 * k];
      g->w[l][k][1] = (int32_t)weights[2 * k + 1];
    }
    if (any) {
      int wexp = weight_shift + row_shift + row_exp - g->aexp - 24 - gain_scale + g->hexp;
      g->wexp[l] = wexp < DN_WEXP_MIN ? DN_WEXP_MIN : (wexp > DN_WEXP_MAX ? DN_WEXP_MAX : wexp);
    }
  }
  return flags;
}

uint32_t dn_filter(int nant, int layers, dn_granule_t *g) {
  return filter_core(nant, layers, g, 0);
}

uint32_t dn_filter_irc(int nant, int layers, dn_granule_t *g) {
  return filter_core(nant, layers, g, 1);
}

// Mask the estimate and normalize it by its block exponent
static void ingress(int nant, int nlayer, int layers, uint32_t ant_mask, const int32_t *h,
                    dn_granule_t *out) {
  int s = 15;

  for (int k = 0; k < nant; k++) {
    for (int l = 0; l < layers; l++) {
      int e = k * nlayer + l;
      int enabled = (ant_mask >> k) & 1;
      int re = enabled ? dn_sext(h[2 * e], 16) : 0;
      int im = enabled ? dn_sext(h[2 * e + 1], 16) : 0;
      out->hn[k][l][0] = re;
      out->hn[k][l][1] = im;
      if (dn_rsb16(re) < s) {
        s = dn_rsb16(re);
      }
      if (dn_rsb16(im) < s) {
        s = dn_rsb16(im);
      }
    }
  }
  out->hexp = s;
  for (int k = 0; k < nant; k++) {
    for (int l = 0; l < layers; l++) {
      out->hn[k][l][0] *= 1 << s;
      out->hn[k][l][1] *= 1 << s;
    }
  }
}

// Scale the upper triangle to 24 bits by the shift of largest, pad, and scale the noise term
static void gram_finish(int layers, dn_wide_t gram[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT][2],
                        dn_wide_t largest, dn_wide_t noise, dn_granule_t *out) {
  int shift = largest ? dn_bitlen(largest) - 23 : 0;
  dn_wide_t noise_m = dn_rhaz(noise, shift);

  for (int i = 0; i < layers; i++) {
    for (int j = i; j < layers; j++) {
      int32_t re = (int32_t)dn_sat(dn_rhaz(gram[i][j][0], shift), DN_MANT_W);
      int32_t im = (int32_t)dn_sat(dn_rhaz(gram[i][j][1], shift), DN_MANT_W);
      out->a24[i][j][0] = re;
      out->a24[i][j][1] = im;
      out->a24[j][i][0] = re;
      out->a24[j][i][1] = -im;
    }
  }
  for (int i = layers; i < out->psize; i++) {
    out->a24[i][i][0] = 1 << 22;
  }
  out->aexp = shift;
  out->sigma_m = (uint32_t)(noise_m > FULL_SCALE_24 ? FULL_SCALE_24 : noise_m);
}

uint32_t dn_granule(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                    uint32_t det_floor, const int32_t *h, dn_granule_t *out) {
  dn_wide_t gram[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT][2];
  dn_wide_t sigma_n;
  dn_wide_t largest = 0;

  memset(out, 0, sizeof(*out));
  if (!granule_args_ok(nant, nlayer, layers)) {
    out->flags = DN_GFLAG_BAD_ARGS;
    return out->flags;
  }
  out->psize = psize_of(layers);
  ingress(nant, nlayer, layers, ant_mask, h, out);

  // Upper triangle of the Gram matrix plus noise
  sigma_n = (dn_wide_t)noise_var << (2 * out->hexp);
  for (int i = 0; i < layers; i++) {
    for (int j = i; j < layers; j++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      for (int k = 0; k < nant; k++) {
        dn_wide_t ar = out->hn[k][i][0];
        dn_wide_t ai = out->hn[k][i][1];
        dn_wide_t br = out->hn[k][j][0];
        dn_wide_t bi = out->hn[k][j][1];
        re += ar * br + ai * bi;
        im += ar * bi - ai * br;
      }
      if (i == j) {
        re += sigma_n;
      }
      gram[i][j][0] = re;
      gram[i][j][1] = im;
      if (wide_abs(re) > largest) {
        largest = wide_abs(re);
      }
      if (wide_abs(im) > largest) {
        largest = wide_abs(im);
      }
    }
  }
  gram_finish(layers, gram, largest, sigma_n, out);

  // Invert, then filter, gain, SINR and weights
  out->flags = dn_invert(out, det_floor);
  out->flags |= dn_filter(nant, layers, out);
  return out->flags;
}

// Inverse residual

// Eigenvalues of a real symmetric matrix by cyclic Jacobi rotations
static void symmetric_eigenvalues(int n, double m[2 * DN_NLAYER_LIMIT][2 * DN_NLAYER_LIMIT],
                                  double *values) {
  for (int sweep = 0; sweep < 100; sweep++) {
    double off = 0;
    double total = 0;

    for (int i = 0; i < n; i++) {
      for (int j = 0; j < n; j++) {
        total += m[i][j] * m[i][j];
        off += i != j ? m[i][j] * m[i][j] : 0;
      }
    }
    if (off <= 1e-30 * total) {
      break;
    }

    for (int p = 0; p < n - 1; p++) {
      for (int q = p + 1; q < n; q++) {
        double theta, t, c, sn;
        if (m[p][q] == 0) {
          continue;
        }
        theta = (m[q][q] - m[p][p]) / (2 * m[p][q]);
        t = (theta >= 0 ? 1 : -1) / (fabs(theta) + sqrt(theta * theta + 1));
        c = 1 / sqrt(t * t + 1);
        sn = t * c;
        for (int k = 0; k < n; k++) {
          double mp = m[k][p];
          double mq = m[k][q];
          m[k][p] = c * mp - sn * mq;
          m[k][q] = sn * mp + c * mq;
        }
        for (int k = 0; k < n; k++) {
          double mp = m[p][k];
          double mq = m[q][k];
          m[p][k] = c * mp - sn * mq;
          m[q][k] = sn * mp + c * mq;
        }
      }
    }
  }
  for (int i = 0; i < n; i++) {
    values[i] = m[i][i];
  }
}

double dn_inverse_residual(int layers, dn_granule_t *g, double *kappa) {
  double real[2 * DN_NLAYER_LIMIT][2 * DN_NLAYER_LIMIT];
  double values[2 * DN_NLAYER_LIMIT];
  double low = INFINITY;
  double high = -INFINITY;
  double worst = 0;
  int p = g->psize;

  // Condition number of the padded A24 through its real embedding
  for (int i = 0; i < p; i++) {
    for (int j = 0; j < p; j++) {
      double re = g->a24[i][j][0];
      double im = g->a24[i][j][1];
      real[i][j] = re;
      real[p + i][p + j] = re;
      real[i][p + j] = -im;
      real[p + i][j] = im;
    }
  }
  symmetric_eigenvalues(2 * p, real, values);
  for (int i = 0; i < 2 * p; i++) {
    low = values[i] < low ? values[i] : low;
    high = values[i] > high ? values[i] : high;
  }
  *kappa = low > 0 ? high / low : INFINITY;

  // A24 Minv - I on the used rows and columns
  assemble_rows(layers, g);
  for (int i = 0; i < layers; i++) {
    for (int j = 0; j < layers; j++) {
      double re = i == j ? -1.0 : 0.0;
      double im = 0;
      for (int m = 0; m < layers; m++) {
        double scale = ldexp(1.0, g->row_exp[m]);
        double ar = g->a24[i][m][0];
        double ai = g->a24[i][m][1];
        double br = g->inv[m][j][0] * scale;
        double bi = g->inv[m][j][1] * scale;
        re += ar * br - ai * bi;
        im += ar * bi + ai * br;
      }
      if (hypot(re, im) > worst) {
        worst = hypot(re, im);
      }
    }
  }
  return worst;
}

// Equalization

void dn_equalize(int nant, int layers, const int32_t *w, const int *wexp, int out_shift,
                 const int32_t *y, int32_t *out) {
  memset(out, 0, DN_NLAYER_LIMIT * 2 * sizeof(out[0]));
  if (nant < 1 || nant > DN_NANT_LIMIT || layers < 0) {
    return;
  }
  if (layers > DN_NLAYER_LIMIT) {
    layers = DN_NLAYER_LIMIT;
  }

  for (int l = 0; l < layers; l++) {
    dn_wide_t re = 0;
    dn_wide_t im = 0;
    int scale = wexp[l] + out_shift;

    for (int k = 0; k < nant; k++) {
      dn_wide_t wr = dn_sext(w[2 * (l * DN_NANT_LIMIT + k)], DN_WGT_W);
      dn_wide_t wi = dn_sext(w[2 * (l * DN_NANT_LIMIT + k) + 1], DN_WGT_W);
      dn_wide_t yr = dn_sext(y[2 * k], 16);
      dn_wide_t yi = dn_sext(y[2 * k + 1], 16);
      re += wr * yr - wi * yi;
      im += wr * yi + wi * yr;
    }
    out[2 * l] = (int32_t)dn_sat(dn_rhaz(re, -scale), DN_OUT_W);
    out[2 * l + 1] = (int32_t)dn_sat(dn_rhaz(im, -scale), DN_OUT_W);
  }
}

// Double-precision path

typedef struct {
  double re;
  double im;
} cplx_t;

static cplx_t cplx(double re, double im) {
  cplx_t z = {re, im};
  return z;
}

static cplx_t cplx_add(cplx_t a, cplx_t b) { return cplx(a.re + b.re, a.im + b.im); }

static cplx_t cplx_sub(cplx_t a, cplx_t b) { return cplx(a.re - b.re, a.im - b.im); }

static cplx_t cplx_mul(cplx_t a, cplx_t b) {
  return cplx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static cplx_t cplx_conj(cplx_t a) { return cplx(a.re, -a.im); }

static cplx_t cplx_div(cplx_t a, cplx_t b) {
  double scale = b.re * b.re + b.im * b.im;
  cplx_t n = cplx_mul(a, cplx_conj(b));
  return cplx(n.re / scale, n.im / scale);
}

static double cplx_abs(cplx_t a) { return hypot(a.re, a.im); }

static int invert_general(int n, const cplx_t *a, cplx_t *inv) {
  cplx_t work[DN_NANT_LIMIT][2 * DN_NANT_LIMIT];
  double scale = 0;

  for (int i = 0; i < n; i++) {
    scale = cplx_abs(a[i * n + i]) > scale ? cplx_abs(a[i * n + i]) : scale;
    for (int j = 0; j < n; j++) {
      work[i][j] = a[i * n + j];
      work[i][n + j] = cplx(i == j ? 1 : 0, 0);
    }
  }
  if (scale == 0) {
    return 0;
  }

  // Gauss-Jordan with partial pivoting
  for (int c = 0; c < n; c++) {
    int pivot = c;
    cplx_t p;

    for (int r = c + 1; r < n; r++) {
      if (cplx_abs(work[r][c]) > cplx_abs(work[pivot][c])) {
        pivot = r;
      }
    }
    if (cplx_abs(work[pivot][c]) <= 1e-12 * scale) {
      return 0;
    }
    for (int j = 0; j < 2 * n; j++) {
      cplx_t t = work[c][j];
      work[c][j] = work[pivot][j];
      work[pivot][j] = t;
    }

    p = work[c][c];
    for (int j = 0; j < 2 * n; j++) {
      work[c][j] = cplx_div(work[c][j], p);
    }
    for (int r = 0; r < n; r++) {
      cplx_t f = work[r][c];
      if (r == c) {
        continue;
      }
      for (int j = 0; j < 2 * n; j++) {
        work[r][j] = cplx_sub(work[r][j], cplx_mul(f, work[c][j]));
      }
    }
  }

  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      inv[i * n + j] = work[i][n + j];
    }
  }
  return 1;
}

static int invert_matrix(int n, cplx_t a[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT],
                         cplx_t inv[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT]) {
  cplx_t flat[DN_NLAYER_LIMIT * DN_NLAYER_LIMIT];
  cplx_t result[DN_NLAYER_LIMIT * DN_NLAYER_LIMIT];

  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      flat[i * n + j] = a[i][j];
    }
  }
  if (!invert_general(n, flat, result)) {
    return 0;
  }
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      inv[i][j] = result[i * n + j];
    }
  }
  return 1;
}

uint32_t dn_dgranule(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                     const int32_t *h, dn_dgranule_t *out) {
  static const cplx_t zero = {0, 0};
  cplx_t hd[DN_NANT_LIMIT][DN_NLAYER_LIMIT];
  cplx_t a[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT];
  cplx_t inv[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT];
  cplx_t g[DN_NLAYER_LIMIT][DN_NANT_LIMIT];

  memset(out, 0, sizeof(*out));
  if (!granule_args_ok(nant, nlayer, layers)) {
    out->flags = DN_DFLAG_SINGULAR;
    return out->flags;
  }

  // Masked estimates in sample units
  for (int k = 0; k < nant; k++) {
    int enabled = (ant_mask >> k) & 1;
    for (int l = 0; l < layers; l++) {
      int e = k * nlayer + l;
      hd[k][l] = enabled ? cplx(dn_sext(h[2 * e], 16), dn_sext(h[2 * e + 1], 16)) : zero;
    }
  }

  // A = H^H H + sigma^2 I
  for (int i = 0; i < layers; i++) {
    for (int j = 0; j < layers; j++) {
      cplx_t sum = zero;
      for (int k = 0; k < nant; k++) {
        sum = cplx_add(sum, cplx_mul(cplx_conj(hd[k][i]), hd[k][j]));
      }
      if (i == j) {
        sum.re += (double)noise_var;
      }
      a[i][j] = sum;
    }
  }
  if (!invert_matrix(layers, a, inv)) {
    out->flags = DN_DFLAG_SINGULAR;
    return out->flags;
  }
  if (noise_var == 0) {
    out->flags |= DN_DFLAG_NOISELESS;
  }

  // G = A^-1 H^H, beta = diag(G H), W = G / beta
  for (int l = 0; l < layers; l++) {
    double beta = 0;

    for (int k = 0; k < nant; k++) {
      cplx_t sum = zero;
      for (int j = 0; j < layers; j++) {
        sum = cplx_add(sum, cplx_mul(inv[l][j], cplx_conj(hd[k][j])));
      }
      g[l][k] = sum;
      beta += cplx_mul(sum, hd[k][l]).re;
    }
    out->beta[l] = beta;
    if (beta <= 1e-12) {
      out->flags |= DN_DFLAG_ZERO_GAIN;
      continue;
    }

    for (int k = 0; k < nant; k++) {
      out->w[l][k][0] = g[l][k].re / beta;
      out->w[l][k][1] = g[l][k].im / beta;
    }
    out->sinr[l] = 1.0 - beta > 0 ? beta / (1.0 - beta) : INFINITY;
  }
  return out->flags;
}

void dn_dequalize(int nant, int layers, const dn_dgranule_t *granule, const int32_t *y,
                  double out[DN_NLAYER_LIMIT][2]) {
  memset(out, 0, DN_NLAYER_LIMIT * 2 * sizeof(out[0][0]));
  if (layers > DN_NLAYER_LIMIT) {
    layers = DN_NLAYER_LIMIT;
  }
  for (int l = 0; l < layers; l++) {
    cplx_t sum = {0, 0};
    for (int k = 0; k < nant && k < DN_NANT_LIMIT; k++) {
      cplx_t weight = cplx(granule->w[l][k][0], granule->w[l][k][1]);
      cplx_t sample = cplx(dn_sext(y[2 * k], 16), dn_sext(y[2 * k + 1], 16));
      sum = cplx_add(sum, cplx_mul(weight, sample));
    }
    out[l][0] = sum.re;
    out[l][1] = sum.im;
  }
}

uint32_t dn_d_granule(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                      const int32_t *h, double *w, double *beta, double *sinr) {
  dn_dgranule_t granule;
  uint32_t flags = dn_dgranule(nant, nlayer, layers, ant_mask, noise_var, h, &granule);

  memcpy(w, granule.w, sizeof(granule.w));
  memcpy(beta, granule.beta, sizeof(granule.beta));
  memcpy(sinr, granule.sinr, sizeof(granule.sinr));
  return flags;
}

void dn_d_equalize(int nant, int layers, const double *w, const int32_t *y, double *out) {
  dn_dgranule_t granule;

  memset(&granule, 0, sizeof(granule));
  memcpy(granule.w, w, sizeof(granule.w));
  dn_dequalize(nant, layers, &granule, y, (double(*)[2])out);
}

// Interference-rejection combining

// Stop on a value outside the width the arithmetic gives it
static void claim(int holds, const char *what) {
  if (!holds) {
    fprintf(stderr, "dn_arith: %s\n", what);
    abort();
  }
}

static int fits_signed(dn_wide_t value, int width) {
  dn_wide_t limit = (dn_wide_t)1 << (width - 1);
  return value >= -limit && value < limit;
}

int dn_cov_beats(int nant) { return 1 + (nant * (nant + 1) / 2 + DN_COV_LANES - 1) / DN_COV_LANES; }

void dn_cov_unpack(int nant, const uint32_t *raw, int dexp[DN_NANT_LIMIT],
                   int32_t m[DN_NANT_LIMIT][DN_NANT_LIMIT][2]) {
  int entry = 0;

  memset(dexp, 0, DN_NANT_LIMIT * sizeof(dexp[0]));
  memset(m, 0, DN_NANT_LIMIT * sizeof(m[0]));

  // Header beat, 16 bits per antenna
  for (int k = 0; k < nant; k++) {
    dexp[k] = dn_sext(raw[k / 2] >> (16 * (k % 2)), DN_DEXP_W);
  }

  // Upper triangle in row-major order from beat 1
  for (int i = 0; i < nant; i++) {
    for (int j = i; j < nant; j++) {
      uint32_t word = raw[DN_COV_LANES + entry++];
      m[i][j][0] = dn_sext(word, 16);
      m[i][j][1] = dn_sext(word >> 16, 16);
    }
  }
}

// Reciprocal square root

uint32_t dn_rsqrt_seed(int index) {
  // floor(2^27 / sqrt(2i + 1) + 0.5) is the largest n with (2n - 1)^2 (2i + 1) <= 2^56
  uint64_t odd = 2 * (uint64_t)index + 1;
  uint64_t limit = 1ull << 56;
  uint64_t n;

  claim(index >= DN_RSQRT_SEED_FIRST && index <= DN_RSQRT_SEED_LAST, "rsqrt seed index");
  n = (uint64_t)(134217728.0 / sqrt((double)odd) + 0.5);
  while ((2 * n + 1) * (2 * n + 1) * odd <= limit) {
    n++;
  }
  while ((2 * n - 1) * (2 * n - 1) * odd > limit) {
    n--;
  }
  return (uint32_t)n;
}

uint32_t dn_rsqrt(int64_t p, int *exponent) {
  uint64_t three = 3ull << 24;
  uint64_t pm;
  uint64_t y;
  int b;
  int e;

  claim(p >= (1ll << 21), "rsqrt operand below 2^21");
  b = dn_bitlen(p) - 1;
  e = (b - 22) >> 1;
  claim(e >= -1 && e <= 11, "rsqrt exponent outside -1 to 11");
  pm = (uint64_t)dn_trunc(p, 2 * e);
  claim(pm >= (1ull << 22) && pm < (1ull << 24), "rsqrt mantissa outside [2^22, 2^24)");

  y = dn_rsqrt_seed((int)(pm >> 17));
  for (int iteration = 0; iteration < 2; iteration++) {
    uint64_t t = (y * y) >> 24;
    uint64_t v = (pm * t) >> 22;
    claim(v < three, "rsqrt correction not positive");
    y = (y * (three - v)) >> 25;
  }
  claim(y <= (1u << 24), "rsqrt result above 2^24");
  *exponent = e;
  return (uint32_t)y;
}

// Covariance inverse

static int masked_out(uint32_t ant_mask, int k) { return !((ant_mask >> k) & 1); }

// Load Rl into X with the shift c
static void cov_load(int nant, uint32_t ant_mask, uint32_t noise_var, dn_cov_t *cov) {
  int um = 0;
  int any = 0;
  int u;

  // Shift from the largest unmasked diagonal and the noise
  for (int i = 0; i < nant; i++) {
    int32_t diagonal = cov->m[i][i][0];
    int bits;
    if (masked_out(ant_mask, i)) {
      continue;
    }
    bits = 2 * cov->dexp[i] + dn_bitlen(diagonal > 0 ? diagonal : 0);
    um = any && um > bits ? um : bits;
    any = 1;
  }
  u = dn_bitlen(noise_var);
  if (any && um > u) {
    u = um;
  }
  cov->csh = u + 1 - 22;
  claim(fits_signed(cov->csh, DN_CSH_W), "c outside its 8 bits");

  // Working matrix, upper triangle then its conjugate
  for (int i = 0; i < nant; i++) {
    for (int j = i; j < nant; j++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      int both = !masked_out(ant_mask, i) && !masked_out(ant_mask, j);

      if (i == j && both) {
        re = dn_rhaz(cov->m[i][i][0], cov->csh - 2 * cov->dexp[i]) + dn_rhaz(noise_var, cov->csh);
        re = dn_sat(re, DN_MANT_W);
        claim(re <= (1 << 22), "loaded diagonal above 2^22");
      } else if (i == j) {
        re = 1 << 22;
      } else if (both) {
        int shift = cov->csh - cov->dexp[i] - cov->dexp[j];
        re = dn_sat(dn_rhaz(cov->m[i][j][0], shift), DN_MANT_W);
        im = dn_sat(dn_rhaz(cov->m[i][j][1], shift), DN_MANT_W);
      }
      cov->x[i][j][0] = (int32_t)re;
      cov->x[i][j][1] = (int32_t)im;
      cov->x[j][i][0] = (int32_t)re;
      cov->x[j][i][1] = (int32_t)-im;
    }
  }
}

static void cov_factor(int nant, uint32_t det_floor, dn_cov_t *cov) {
  dn_wide_t pivot_floor = (dn_wide_t)det_floor << 21;

  for (int j = 0; j < nant; j++) {
    dn_wide_t a_re[DN_NANT_LIMIT];
    dn_wide_t a_im[DN_NANT_LIMIT];
    dn_wide_t pivot;
    dn_wide_t pm;
    dn_wide_t diagonal;
    uint32_t y;
    int e;

    // Column j of X 2^22 less the earlier columns
    for (int i = j; i < nant; i++) {
      dn_wide_t re = (dn_wide_t)cov->x[i][j][0] << 22;
      dn_wide_t im = (dn_wide_t)cov->x[i][j][1] << 22;
      for (int k = 0; k < j; k++) {
        dn_wide_t lr = cov->l[i][k][0];
        dn_wide_t li = cov->l[i][k][1];
        dn_wide_t mr = cov->l[j][k][0];
        dn_wide_t mi = cov->l[j][k][1];
        re -= lr * mr + li * mi;
        im -= li * mr - lr * mi;
      }
      claim(fits_signed(re, 64) && fits_signed(im, 64), "Cholesky column outside 64 bits");
      a_re[i] = re;
      a_im[i] = im;
    }

    // Pivot with its floor
    pivot = a_re[j];
    if (pivot < pivot_floor) {
      pivot = pivot_floor;
      cov->floored = 1;
    }
    cov->pivot[j] = (int64_t)pivot;
    y = dn_rsqrt((int64_t)pivot, &e);
    cov->rsqrt[j] = y;
    cov->rsqrt_exp[j] = e;

    // Diagonal and the entries below it
    pm = dn_trunc(pivot, 2 * e);
    diagonal = dn_rhaz(pm * y, 35 - e);
    claim(fits_signed(diagonal, DN_MANT_W), "L diagonal outside 24 bits");
    cov->l[j][j][0] = (int32_t)diagonal;
    cov->l[j][j][1] = 0;
    for (int i = j + 1; i < nant; i++) {
      dn_wide_t am_re = dn_sat(dn_rhaz(a_re[i], e + 10), 26);
      dn_wide_t am_im = dn_sat(dn_rhaz(a_im[i], e + 10), 26);
      cov->l[i][j][0] = (int32_t)dn_sat(dn_rhaz(am_re * y, 25), DN_MANT_W);
      cov->l[i][j][1] = (int32_t)dn_sat(dn_rhaz(am_im * y, 25), DN_MANT_W);
    }
  }
}

// Saturate and note whether the value was clamped
static dn_wide_t sat_noted(dn_wide_t value, int width, int *clamped) {
  dn_wide_t result = dn_sat(value, width);

  if (result != value) {
    *clamped = 1;
  }
  return result;
}

static void cov_triangular_inverse(int nant, dn_cov_t *cov) {
  int top = 0;
  int32_t largest = 0;

  // Group exponent from the largest reciprocal
  for (int i = 0; i < nant; i++) {
    int bits = dn_bitlen(cov->rsqrt[i]) - 35 - cov->rsqrt_exp[i];
    top = i == 0 || bits > top ? bits : top;
  }
  cov->gv = top - 19;
  claim(fits_signed(cov->gv, DN_VGEXP_W), "gv outside its 8 bits");

  // Diagonal
  for (int i = 0; i < nant; i++) {
    int shift = 35 + cov->rsqrt_exp[i] + cov->gv;
    claim(shift >= 5 && shift <= 18, "Vm diagonal shift outside 5 to 18");
    cov->v[i][i][0] = (int32_t)dn_rhaz(cov->rsqrt[i], shift);
    cov->v[i][i][1] = 0;
    largest = cov->v[i][i][0] > largest ? cov->v[i][i][0] : largest;
  }
  claim(largest >= (1 << 18) && largest <= (1 << 19), "largest Vm diagonal outside [2^18, 2^19]");

  // Rows below, each from every earlier row
  for (int i = 1; i < nant; i++) {
    dn_wide_t y = cov->rsqrt[i];
    int e = cov->rsqrt_exp[i];
    for (int j = 0; j < i; j++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      dn_wide_t sr_re, sr_im;
      for (int k = j; k < i; k++) {
        dn_wide_t lr = cov->l[i][k][0];
        dn_wide_t li = cov->l[i][k][1];
        dn_wide_t vr = cov->v[k][j][0];
        dn_wide_t vi = cov->v[k][j][1];
        re += lr * vr - li * vi;
        im += lr * vi + li * vr;
      }
      sr_re = sat_noted(dn_rhaz(re, e + 9), 28, &cov->clamped);
      sr_im = sat_noted(dn_rhaz(im, e + 9), 28, &cov->clamped);
      cov->v[i][j][0] = (int32_t)sat_noted(dn_rhaz(-sr_re * y, 26), DN_MANT_W, &cov->clamped);
      cov->v[i][j][1] = (int32_t)sat_noted(dn_rhaz(-sr_im * y, 26), DN_MANT_W, &cov->clamped);
    }
  }
}

static void cov_product(int nant, dn_cov_t *cov) {
  dn_wide_t upper[DN_NANT_LIMIT * (DN_NANT_LIMIT + 1)];
  dn_wide_t diagonal = 0;
  dn_wide_t others = 0;
  int count = 0;

  // Upper triangle of Vm^H Vm, exact
  for (int i = 0; i < nant; i++) {
    for (int j = i; j < nant; j++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      for (int k = j; k < nant; k++) {
        dn_wide_t ar = cov->v[k][i][0];
        dn_wide_t ai = cov->v[k][i][1];
        dn_wide_t br = cov->v[k][j][0];
        dn_wide_t bi = cov->v[k][j][1];
        re += ar * br + ai * bi;
        im += ar * bi - ai * br;
      }
      if (i == j) {
        claim(im == 0, "Qw diagonal not real");
        diagonal = re > diagonal ? re : diagonal;
      } else {
        others = wide_abs(re) > others ? wide_abs(re) : others;
        others = wide_abs(im) > others ? wide_abs(im) : others;
      }
      upper[count++] = re;
      upper[count++] = im;
    }
  }
  claim(others <= diagonal, "Qw largest component off the diagonal");

  // One block exponent for the triangle
  cov->sq = dn_blocknorm(upper, count, DN_MANT_W);
  count = 0;
  for (int i = 0; i < nant; i++) {
    for (int j = i; j < nant; j++) {
      cov->q[i][j][0] = (int32_t)upper[count++];
      cov->q[i][j][1] = (int32_t)upper[count++];
    }
  }
  cov->qexp = 2 * cov->gv + cov->sq + 22 - cov->csh;
  claim(fits_signed(cov->qexp, DN_QEXP_W), "qexp outside its 10 bits");
}

uint32_t dn_cov_invert(int nant, uint32_t ant_mask, uint32_t noise_var, uint32_t det_floor,
                       const uint32_t *raw, dn_cov_t *out) {
  memset(out, 0, sizeof(*out));
  if (nant < 1 || nant > DN_NANT_LIMIT || det_floor < 1 || det_floor >= (1u << 23)) {
    return DN_GFLAG_BAD_ARGS;
  }
  out->nant = nant;
  out->ant_mask = ant_mask;

  dn_cov_unpack(nant, raw, out->dexp, out->m);
  cov_load(nant, ant_mask, noise_var, out);
  cov_factor(nant, det_floor, out);
  cov_triangular_inverse(nant, out);
  cov_product(nant, out);

  out->singular = out->floored || out->clamped;
  return out->singular ? DN_GFLAG_NEAR_SINGULAR : 0;
}

// Whitening

int dn_whiten(int nant, int nlayer, const int32_t q[DN_NANT_LIMIT][DN_NANT_LIMIT][2], int qexp,
              const int32_t hn[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2], int hexp,
              int32_t bm[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2], int *sb) {
  dn_wide_t wide[2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT];
  int count = 0;
  int uexp;

  // Qf Hn with the lower triangle of Qf from the upper one of Qm
  for (int k = 0; k < nant; k++) {
    for (int l = 0; l < nlayer; l++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      for (int m = 0; m < nant; m++) {
        dn_wide_t qr = k <= m ? q[k][m][0] : q[m][k][0];
        dn_wide_t qi = k <= m ? q[k][m][1] : -(dn_wide_t)q[m][k][1];
        dn_wide_t hr = hn[m][l][0];
        dn_wide_t hi = hn[m][l][1];
        re += qr * hr - qi * hi;
        im += qr * hi + qi * hr;
      }
      wide[count++] = re;
      wide[count++] = im;
    }
  }

  *sb = dn_blocknorm(wide, count, DN_WHT_W);
  memset(bm, 0, DN_NANT_LIMIT * sizeof(bm[0]));
  count = 0;
  for (int k = 0; k < nant; k++) {
    for (int l = 0; l < nlayer; l++) {
      bm[k][l][0] = (int32_t)wide[count++];
      bm[k][l][1] = (int32_t)wide[count++];
    }
  }
  uexp = 2 * hexp - *sb - qexp;
  claim(fits_signed(uexp, DN_UEXP_W), "uexp outside its 10 bits");
  return uexp;
}

// IRC granule

uint32_t dn_granule_irc(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t det_floor,
                        const int32_t *h, const int32_t q[DN_NANT_LIMIT][DN_NANT_LIMIT][2],
                        int qexp, int cov_singular, int cov_missing, dn_granule_t *out) {
  dn_wide_t gram[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT][2];
  dn_wide_t one_n;
  dn_wide_t largest = 0;
  int power;

  memset(out, 0, sizeof(*out));
  if (!granule_args_ok(nant, nlayer, layers)) {
    out->flags = DN_GFLAG_BAD_ARGS;
    return out->flags;
  }
  out->irc = 1;
  out->psize = psize_of(layers);
  ingress(nant, nlayer, layers, ant_mask, h, out);

  // Whiten, or leave bm at zero for a missing group
  if (!cov_missing) {
    out->uexp = dn_whiten(nant, nlayer, q, qexp, out->hn, out->hexp, out->bm, &out->sb);
  }

  // Hn^H Bm with a real diagonal, plus the identity
  power = out->uexp < 0 ? 0 : (out->uexp > 61 ? 61 : out->uexp);
  one_n = (dn_wide_t)1 << power;
  for (int i = 0; i < layers; i++) {
    for (int j = i; j < layers; j++) {
      dn_wide_t re = 0;
      dn_wide_t im = 0;
      for (int k = 0; k < nant; k++) {
        dn_wide_t ar = out->hn[k][i][0];
        dn_wide_t ai = out->hn[k][i][1];
        dn_wide_t br = out->bm[k][j][0];
        dn_wide_t bi = out->bm[k][j][1];
        re += ar * br + ai * bi;
        im += ar * bi - ai * br;
      }
      if (i == j) {
        re += one_n;
        im = 0;
        largest = wide_abs(re) > largest ? wide_abs(re) : largest;
      }
      claim(fits_signed(re, 64) && fits_signed(im, 64), "IRC Gram entry outside 64 bits");
      gram[i][j][0] = re;
      gram[i][j][1] = im;
    }
  }
  gram_finish(layers, gram, largest, one_n, out);

  // Invert and filter
  out->flags = dn_invert(out, det_floor);
  out->flags |= dn_filter_irc(nant, layers, out);

  // Flags from the group
  if (cov_missing) {
    out->flags = DN_GFLAG_COV_MISSING;
    memset(out->sinr, 0, sizeof(out->sinr));
  } else if (cov_singular) {
    out->flags |= DN_GFLAG_NEAR_SINGULAR;
  }
  return out->flags;
}

// Covariance residual

// Eigenvalues of a real symmetric n x n matrix held row-major, by cyclic Jacobi rotations
static void jacobi_eigenvalues(int n, double *m, double *values) {
  for (int sweep = 0; sweep < 100; sweep++) {
    double off = 0;
    double total = 0;

    for (int i = 0; i < n; i++) {
      for (int j = 0; j < n; j++) {
        total += m[i * n + j] * m[i * n + j];
        off += i != j ? m[i * n + j] * m[i * n + j] : 0;
      }
    }
    if (off <= 1e-30 * total) {
      break;
    }

    for (int p = 0; p < n - 1; p++) {
      for (int q = p + 1; q < n; q++) {
        double theta, t, c, sn;
        if (m[p * n + q] == 0) {
          continue;
        }
        theta = (m[q * n + q] - m[p * n + p]) / (2 * m[p * n + q]);
        t = (theta >= 0 ? 1 : -1) / (fabs(theta) + sqrt(theta * theta + 1));
        c = 1 / sqrt(t * t + 1);
        sn = t * c;
        for (int k = 0; k < n; k++) {
          double mp = m[k * n + p];
          double mq = m[k * n + q];
          m[k * n + p] = c * mp - sn * mq;
          m[k * n + q] = sn * mp + c * mq;
        }
        for (int k = 0; k < n; k++) {
          double mp = m[p * n + k];
          double mq = m[q * n + k];
          m[p * n + k] = c * mp - sn * mq;
          m[q * n + k] = sn * mp + c * mq;
        }
      }
    }
  }
  for (int i = 0; i < n; i++) {
    values[i] = m[i * n + i];
  }
}

double dn_cov_residual(const dn_cov_t *cov, double *kappa) {
  double real[4 * DN_NANT_LIMIT * DN_NANT_LIMIT];
  double values[2 * DN_NANT_LIMIT];
  double scale = ldexp(1.0, 2 * cov->gv + cov->sq + 22);
  double low = INFINITY;
  double high = -INFINITY;
  double worst = 0;
  int n = cov->nant;
  int w = 2 * n;

  // Condition number of Xd through its real embedding
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      double re = cov->x[i][j][0];
      double im = cov->x[i][j][1];
      real[i * w + j] = re;
      real[(n + i) * w + n + j] = re;
      real[i * w + n + j] = -im;
      real[(n + i) * w + j] = im;
    }
  }
  jacobi_eigenvalues(w, real, values);
  for (int i = 0; i < w; i++) {
    low = values[i] < low ? values[i] : low;
    high = values[i] > high ? values[i] : high;
  }
  *kappa = low > 0 ? high / low : INFINITY;

  // Xd Qd - I with Qd Hermitian from its upper triangle
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) {
      double re = i == j ? -1.0 : 0.0;
      double im = 0;
      for (int m = 0; m < n; m++) {
        double xr = cov->x[i][m][0];
        double xi = cov->x[i][m][1];
        double qr = (m <= j ? cov->q[m][j][0] : cov->q[j][m][0]) * scale;
        double qi = (m <= j ? cov->q[m][j][1] : -cov->q[j][m][1]) * scale;
        re += xr * qr - xi * qi;
        im += xr * qi + xi * qr;
      }
      worst = hypot(re, im) > worst ? hypot(re, im) : worst;
    }
  }
  return worst;
}

// Double-precision MMSE-IRC


void dn_dcov_loaded(int nant, uint32_t ant_mask, uint32_t noise_var, const uint32_t *raw,
                    double rl[DN_NANT_LIMIT][DN_NANT_LIMIT][2]) {
  int dexp[DN_NANT_LIMIT];
  int32_t m[DN_NANT_LIMIT][DN_NANT_LIMIT][2];

  memset(rl, 0, DN_NANT_LIMIT * sizeof(rl[0]));
  if (nant < 1 || nant > DN_NANT_LIMIT) {
    return;
  }
  dn_cov_unpack(nant, raw, dexp, m);
  for (int i = 0; i < nant; i++) {
    for (int j = i; j < nant; j++) {
      double scale = ldexp(1.0, dexp[i] + dexp[j]);
      int both = !masked_out(ant_mask, i) && !masked_out(ant_mask, j);
      double re = 0;
      double im = 0;

      if (i == j) {
        re = both ? m[i][i][0] * scale + (double)noise_var : 1.0;
      } else if (both) {
        re = m[i][j][0] * scale;
        im = m[i][j][1] * scale;
      }
      rl[i][j][0] = re;
      rl[i][j][1] = im;
      rl[j][i][0] = re;
      rl[j][i][1] = -im;
    }
  }
}

uint32_t dn_dgranule_irc(int nant, int nlayer, int layers, uint32_t ant_mask,
                         const double rl[DN_NANT_LIMIT][DN_NANT_LIMIT][2], const int32_t *h,
                         dn_dgranule_t *out) {
  static const cplx_t zero = {0, 0};
  cplx_t r[DN_NANT_LIMIT * DN_NANT_LIMIT];
  cplx_t rinv[DN_NANT_LIMIT * DN_NANT_LIMIT];
  cplx_t hd[DN_NANT_LIMIT][DN_NLAYER_LIMIT];
  cplx_t b[DN_NANT_LIMIT][DN_NLAYER_LIMIT];
  cplx_t a[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT];
  cplx_t inv[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT];

  memset(out, 0, sizeof(*out));
  if (!granule_args_ok(nant, nlayer, layers)) {
    out->flags = DN_DFLAG_SINGULAR;
    return out->flags;
  }

  // Masked estimates in sample units
  for (int k = 0; k < nant; k++) {
    int enabled = (ant_mask >> k) & 1;
    for (int l = 0; l < layers; l++) {
      int e = k * nlayer + l;
      hd[k][l] = enabled ? cplx(dn_sext(h[2 * e], 16), dn_sext(h[2 * e + 1], 16)) : zero;
    }
  }

  // B = Rl^-1 H
  for (int i = 0; i < nant; i++) {
    for (int j = 0; j < nant; j++) {
      r[i * nant + j] = cplx(rl[i][j][0], rl[i][j][1]);
    }
  }
  if (!invert_general(nant, r, rinv)) {
    out->flags = DN_DFLAG_SINGULAR;
    return out->flags;
  }
  for (int k = 0; k < nant; k++) {
    for (int l = 0; l < layers; l++) {
      cplx_t sum = zero;
      for (int m = 0; m < nant; m++) {
        sum = cplx_add(sum, cplx_mul(rinv[k * nant + m], hd[m][l]));
      }
      b[k][l] = sum;
    }
  }

  // A = H^H B + I, made exactly Hermitian
  for (int i = 0; i < layers; i++) {
    for (int j = i; j < layers; j++) {
      cplx_t sum = zero;
      for (int k = 0; k < nant; k++) {
        sum = cplx_add(sum, cplx_mul(cplx_conj(hd[k][i]), b[k][j]));
      }
      if (i == j) {
        sum = cplx(sum.re + 1.0, 0);
      }
      a[i][j] = sum;
      a[j][i] = cplx_conj(sum);
    }
  }
  if (!invert_matrix(layers, a, inv)) {
    out->flags = DN_DFLAG_SINGULAR;
    return out->flags;
  }

  // G = A^-1 B^H, 1 - beta = [A^-1]_ll, W = G / beta
  for (int l = 0; l < layers; l++) {
    double complement = inv[l][l].re;
    double beta = 1.0 - complement;

    out->beta[l] = beta;
    if (beta <= 1e-12) {
      out->flags |= DN_DFLAG_ZERO_GAIN;
      continue;
    }
    for (int k = 0; k < nant; k++) {
      cplx_t sum = zero;
      for (int j = 0; j < layers; j++) {
        sum = cplx_add(sum, cplx_mul(inv[l][j], cplx_conj(b[k][j])));
      }
      out->w[l][k][0] = sum.re / beta;
      out->w[l][k][1] = sum.im / beta;
    }
    out->sinr[l] = complement > 0 ? beta / complement : INFINITY;
  }
  return out->flags;
}

uint32_t dn_d_granule_irc(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                          const uint32_t *raw, const int32_t *h, double *w, double *beta,
                          double *sinr) {
  double rl[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  dn_dgranule_t granule;
  uint32_t flags;

  dn_dcov_loaded(nant, ant_mask, noise_var, raw, rl);
  flags = dn_dgranule_irc(nant, nlayer, layers, ant_mask, rl, h, &granule);
  memcpy(w, granule.w, sizeof(granule.w));
  memcpy(beta, granule.beta, sizeof(granule.beta));
  memcpy(sinr, granule.sinr, sizeof(granule.sinr));
  return flags;
}
