// Dunite-MMSE arithmetic DPI-C functions

#include <math.h>
#include <string.h>

#include "dn_arith.h"
#include "svdpi.h"

// Verilator compiles this file as C++ without its generated DPI header.
#ifdef __cplusplus
extern "C" {
#endif

unsigned int dn_c_recip(unsigned int x) { return dn_recip(x); }

void dn_c_inv2(int a, int br, int bi, int d, int e, unsigned int floor_reg, int *oa, int *obr,
               int *obi, int *od, int *eo, int *flag) {
  int32_t out[4];

  *flag = dn_inv2(dn_sext(a, DN_MANT_W), dn_sext(br, DN_MANT_W), dn_sext(bi, DN_MANT_W),
                  dn_sext(d, DN_MANT_W), e, floor_reg & 0xFFFFFFu, out, eo);
  *oa = out[0];
  *obr = out[1];
  *obi = out[2];
  *od = out[3];
}

static void block_in(const int *source, int32_t block[8]) {
  for (int i = 0; i < 8; i++) {
    block[i] = dn_sext(source[i], DN_MANT_W);
  }
}

void dn_c_mul2(const int *x, int xe, int opx, const int *y, int ye, int opy, int *z, int *ze) {
  int32_t xb[8], yb[8], zb[8];

  block_in(x, xb);
  block_in(y, yb);
  dn_mul2(xb, xe, opx, yb, ye, opy, zb, ze);
  memcpy(z, zb, sizeof(zb));
}

void dn_c_add2(const int *x, int xe, int sx, const int *y, int ye, int sy, const int *w, int we,
               int sw, int *z, int *ze) {
  int32_t xb[8], yb[8], wb[8], zb[8];

  block_in(x, xb);
  block_in(y, yb);
  block_in(w, wb);
  dn_add2(xb, xe, sx, yb, ye, sy, wb, we, sw, zb, ze);
  memcpy(z, zb, sizeof(zb));
}

static void granule_out(const dn_granule_t *g, int *a24, int *inv_blk, int *inv_bexp, int *w,
                        int *wexp, int *sinr) {
  for (int i = 0; i < DN_NLAYER_LIMIT; i++) {
    for (int j = 0; j < DN_NLAYER_LIMIT; j++) {
      a24[2 * (i * 8 + j)] = g->a24[i][j][0];
      a24[2 * (i * 8 + j) + 1] = g->a24[i][j][1];
    }
  }
  for (int r = 0; r < DN_NLAYER_LIMIT / 2; r++) {
    for (int c = 0; c < DN_NLAYER_LIMIT / 2; c++) {
      inv_bexp[r * 4 + c] = g->inv_bexp[r][c];
      for (int e = 0; e < 8; e++) {
        inv_blk[8 * (r * 4 + c) + e] = g->inv_blk[r][c][e];
      }
    }
  }
  for (int l = 0; l < DN_NLAYER_LIMIT; l++) {
    wexp[l] = g->wexp[l];
    sinr[l] = (int)g->sinr[l];
    for (int k = 0; k < DN_NANT_LIMIT; k++) {
      w[2 * (l * 32 + k)] = g->w[l][k][0];
      w[2 * (l * 32 + k) + 1] = g->w[l][k][1];
    }
  }
}

void dn_c_granule(int nant, int nlayer, int layers, unsigned int mask, unsigned int noise_var,
                  unsigned int det_floor, const int *h, int *hexp, int *a24, int *aexp,
                  int *sigma_m, int *inv_blk, int *inv_bexp, int *w, int *wexp, int *sinr,
                  int *flags) {
  dn_granule_t g;

  dn_granule(nant, nlayer, layers, mask, noise_var, det_floor & 0xFFFFFFu, h, &g);

  *hexp = g.hexp;
  *aexp = g.aexp;
  *sigma_m = (int)g.sigma_m;
  *flags = (int)g.flags;
  granule_out(&g, a24, inv_blk, inv_bexp, w, wexp, sinr);
}

int dn_c_pivots(int nant, int nlayer, int layers, unsigned int mask, unsigned int noise_var,
                unsigned int det_floor, const int *h, int *a, int *d, long long *block_det,
                long long *det, int *flag) {
  dn_granule_t g;

  dn_granule(nant, nlayer, layers, mask, noise_var, det_floor & 0xFFFFFFu, h, &g);
  for (int i = 0; i < DN_INV2_LIMIT; i++) {
    int used = i < g.inv2_count;
    a[i] = used ? g.inv2[i].a : 0;
    d[i] = used ? g.inv2[i].d : 0;
    block_det[i] = used ? g.inv2[i].block_det : 0;
    det[i] = used ? g.inv2[i].det : 0;
    flag[i] = used ? g.inv2[i].flag : 0;
  }
  return g.inv2_count;
}

void dn_c_filter(int nant, int layers, const int *hn, int hexp, const int *inv_blk,
                 const int *inv_bexp, int aexp, unsigned int sigma_m, int *w, int *wexp, int *sinr,
                 int *flags) {
  dn_granule_t g;

  memset(&g, 0, sizeof(g));
  memset(w, 0, 2 * DN_NLAYER_LIMIT * DN_NANT_LIMIT * sizeof(w[0]));
  memset(wexp, 0, DN_NLAYER_LIMIT * sizeof(wexp[0]));
  memset(sinr, 0, DN_NLAYER_LIMIT * sizeof(sinr[0]));
  if (nant < 1 || nant > DN_NANT_LIMIT || layers < 1 || layers > DN_NLAYER_LIMIT) {
    *flags = (int)DN_GFLAG_BAD_ARGS;
    return;
  }

  // Unpack the filter inputs
  g.hexp = hexp;
  g.aexp = aexp;
  g.sigma_m = sigma_m;
  for (int k = 0; k < nant; k++) {
    for (int l = 0; l < layers; l++) {
      g.hn[k][l][0] = dn_sext(hn[2 * (k * 8 + l)], 16);
      g.hn[k][l][1] = dn_sext(hn[2 * (k * 8 + l) + 1], 16);
    }
  }
  for (int b = 0; b < 16; b++) {
    g.inv_bexp[b / 4][b % 4] = dn_sext(inv_bexp[b], 10);
    for (int e = 0; e < 8; e++) {
      g.inv_blk[b / 4][b % 4][e] = dn_sext(inv_blk[8 * b + e], DN_MANT_W);
    }
  }

  *flags = (int)dn_filter(nant, layers, &g);
  for (int l = 0; l < DN_NLAYER_LIMIT; l++) {
    wexp[l] = g.wexp[l];
    sinr[l] = (int)g.sinr[l];
    for (int k = 0; k < DN_NANT_LIMIT; k++) {
      w[2 * (l * 32 + k)] = g.w[l][k][0];
      w[2 * (l * 32 + k) + 1] = g.w[l][k][1];
    }
  }
}

int dn_c_invert(int layers, const int *a24, unsigned int det_floor, int *inv_blk, int *inv_bexp) {
  dn_granule_t g;
  int flags;

  memset(&g, 0, sizeof(g));
  if (layers < 1 || layers > DN_NLAYER_LIMIT) {
    return (int)DN_GFLAG_BAD_ARGS;
  }
  g.psize = layers <= 2 ? 2 : (layers <= 4 ? 4 : 8);
  for (int i = 0; i < DN_NLAYER_LIMIT; i++) {
    for (int j = 0; j < DN_NLAYER_LIMIT; j++) {
      g.a24[i][j][0] = dn_sext(a24[2 * (i * 8 + j)], DN_MANT_W);
      g.a24[i][j][1] = dn_sext(a24[2 * (i * 8 + j) + 1], DN_MANT_W);
    }
  }

  flags = (int)dn_invert(&g, det_floor & 0xFFFFFFu);
  for (int b = 0; b < 16; b++) {
    inv_bexp[b] = g.inv_bexp[b / 4][b % 4];
    for (int e = 0; e < 8; e++) {
      inv_blk[8 * b + e] = g.inv_blk[b / 4][b % 4][e];
    }
  }
  return flags;
}

double dn_c_residual(int layers, const int *a24, const int *inv_blk, const int *inv_bexp,
                     unsigned int det_floor, double *kappa, int *flags) {
  dn_granule_t g;

  memset(&g, 0, sizeof(g));
  *kappa = INFINITY;
  if (layers < 1 || layers > DN_NLAYER_LIMIT) {
    *flags = (int)DN_GFLAG_BAD_ARGS;
    return INFINITY;
  }

  // Padded matrix as written, and the model's own flag for it
  g.psize = layers <= 2 ? 2 : (layers <= 4 ? 4 : 8);
  for (int i = 0; i < DN_NLAYER_LIMIT; i++) {
    for (int j = 0; j < DN_NLAYER_LIMIT; j++) {
      g.a24[i][j][0] = dn_sext(a24[2 * (i * 8 + j)], DN_MANT_W);
      g.a24[i][j][1] = dn_sext(a24[2 * (i * 8 + j) + 1], DN_MANT_W);
    }
  }
  *flags = (int)dn_invert(&g, det_floor & 0xFFFFFFu);

  // Residual of the blocks that were read
  for (int b = 0; b < 16; b++) {
    g.inv_bexp[b / 4][b % 4] = dn_sext(inv_bexp[b], 10);
    for (int e = 0; e < 8; e++) {
      g.inv_blk[b / 4][b % 4][e] = dn_sext(inv_blk[8 * b + e], DN_MANT_W);
    }
  }
  return dn_inverse_residual(layers, &g, kappa);
}

void dn_c_equalize(int nant, int layers, const int *w, const int *wexp, int out_shift,
                   const int *y, int *out) {
  dn_equalize(nant, layers, w, wexp, out_shift, y, out);
}

// Interference-rejection combining

static void cov_run(int nant, unsigned int mask, unsigned int noise_var, unsigned int det_floor,
                    const int *raw, dn_cov_t *cov) {
  uint32_t words[DN_COV_WORDS];

  for (int i = 0; i < DN_COV_WORDS; i++) {
    words[i] = (uint32_t)raw[i];
  }
  dn_cov_invert(nant, mask, noise_var, det_floor & 0xFFFFFFu, words, cov);
}

// Matrix [i][j] to the flat layout, entry (i, j) at 2 * (32 * i + j)
static void matrix_out(const int32_t m[DN_NANT_LIMIT][DN_NANT_LIMIT][2], int *flat) {
  for (int i = 0; i < DN_NANT_LIMIT; i++) {
    for (int j = 0; j < DN_NANT_LIMIT; j++) {
      flat[2 * (DN_NANT_LIMIT * i + j)] = m[i][j][0];
      flat[2 * (DN_NANT_LIMIT * i + j) + 1] = m[i][j][1];
    }
  }
}

// Upper triangle of Qm from the flat layout, 24-bit fields sign-extended
static void q_in(const int *flat, int32_t q[DN_NANT_LIMIT][DN_NANT_LIMIT][2]) {
  memset(q, 0, DN_NANT_LIMIT * sizeof(q[0]));
  for (int i = 0; i < DN_NANT_LIMIT; i++) {
    for (int j = i; j < DN_NANT_LIMIT; j++) {
      q[i][j][0] = dn_sext(flat[2 * (DN_NANT_LIMIT * i + j)], DN_MANT_W);
      q[i][j][1] = dn_sext(flat[2 * (DN_NANT_LIMIT * i + j) + 1], DN_MANT_W);
    }
  }
}

void dn_c_cov_invert(int nant, unsigned int mask, unsigned int noise_var, unsigned int det_floor,
                     const int *raw, int *csh, int *q, int *qexp, int *singular) {
  dn_cov_t cov;

  cov_run(nant, mask, noise_var, det_floor, raw, &cov);
  *csh = cov.csh;
  *qexp = cov.qexp;
  *singular = cov.singular;
  matrix_out(cov.q, q);
}

void dn_c_cov_detail(int nant, unsigned int mask, unsigned int noise_var, unsigned int det_floor,
                     const int *raw, int *x, int *l, int *y, int *e, long long *pivot, int *gv,
                     int *v, int *sq) {
  dn_cov_t cov;

  cov_run(nant, mask, noise_var, det_floor, raw, &cov);
  matrix_out(cov.x, x);
  matrix_out(cov.l, l);
  matrix_out(cov.v, v);
  for (int i = 0; i < DN_NANT_LIMIT; i++) {
    y[i] = (int)cov.rsqrt[i];
    e[i] = cov.rsqrt_exp[i];
    pivot[i] = cov.pivot[i];
  }
  *gv = cov.gv;
  *sq = cov.sq;
}

// Estimate-shaped values, entry e = antenna * stride + layer at [2 * e]
static void estimate_in(const int *flat, int nant, int layers, int stride,
                        int32_t m[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2]) {
  memset(m, 0, DN_NANT_LIMIT * sizeof(m[0]));
  for (int k = 0; k < nant; k++) {
    for (int j = 0; j < layers; j++) {
      m[k][j][0] = dn_sext(flat[2 * (k * stride + j)], 16);
      m[k][j][1] = dn_sext(flat[2 * (k * stride + j) + 1], 16);
    }
  }
}

static void estimate_out(const int32_t m[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2], int nant, int layers,
                         int stride, int *flat) {
  memset(flat, 0, 2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT * sizeof(flat[0]));
  for (int k = 0; k < nant; k++) {
    for (int j = 0; j < layers; j++) {
      flat[2 * (k * stride + j)] = m[k][j][0];
      flat[2 * (k * stride + j) + 1] = m[k][j][1];
    }
  }
}

void dn_c_whiten(int nant, int nlayer, const int *q, int qexp, const int *hn, int hexp, int *bm,
                 int *sb, int *uexp) {
  int32_t qm[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  int32_t hm[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2];
  int32_t whitened[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2];

  *sb = 0;
  *uexp = 0;
  memset(bm, 0, 2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT * sizeof(bm[0]));
  if (nant < 1 || nant > DN_NANT_LIMIT || nlayer < 1 || nlayer > DN_NLAYER_LIMIT) {
    return;
  }
  q_in(q, qm);
  estimate_in(hn, nant, nlayer, nlayer, hm);
  *uexp = dn_whiten(nant, nlayer, qm, dn_sext(qexp, DN_QEXP_W), hm, hexp, whitened, sb);
  estimate_out(whitened, nant, nlayer, nlayer, bm);
}

void dn_c_granule_irc(int nant, int nlayer, int layers, unsigned int mask, unsigned int det_floor,
                      const int *h, const int *q, int qexp, int cov_singular, int cov_missing,
                      int *hexp, int *bm, int *sb, int *uexp, int *a24, int *aexp, int *one_m,
                      int *inv_blk, int *inv_bexp, int *w, int *wexp, int *sinr, int *flags) {
  int32_t qm[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  dn_granule_t g;

  q_in(q, qm);
  dn_granule_irc(nant, nlayer, layers, mask, det_floor & 0xFFFFFFu, h, qm,
                 dn_sext(qexp, DN_QEXP_W), cov_singular != 0, cov_missing != 0, &g);

  *hexp = g.hexp;
  *sb = g.sb;
  *uexp = g.uexp;
  *aexp = g.aexp;
  *one_m = (int)g.sigma_m;
  *flags = (int)g.flags;
  if (g.flags & DN_GFLAG_BAD_ARGS) {
    memset(bm, 0, 2 * DN_NANT_LIMIT * DN_NLAYER_LIMIT * sizeof(bm[0]));
  } else {
    estimate_out(g.bm, nant, nlayer, nlayer, bm);
  }
  granule_out(&g, a24, inv_blk, inv_bexp, w, wexp, sinr);
}

void dn_c_filter_irc(int nant, int layers, const int *bm, int hexp, const int *inv_blk,
                     const int *inv_bexp, int aexp, unsigned int one_m, int *w, int *wexp,
                     int *sinr, int *flags) {
  dn_granule_t g;

  memset(&g, 0, sizeof(g));
  memset(w, 0, 2 * DN_NLAYER_LIMIT * DN_NANT_LIMIT * sizeof(w[0]));
  memset(wexp, 0, DN_NLAYER_LIMIT * sizeof(wexp[0]));
  memset(sinr, 0, DN_NLAYER_LIMIT * sizeof(sinr[0]));
  if (nant < 1 || nant > DN_NANT_LIMIT || layers < 1 || layers > DN_NLAYER_LIMIT) {
    *flags = (int)DN_GFLAG_BAD_ARGS;
    return;
  }

  // Unpack the filter inputs
  g.irc = 1;
  g.hexp = hexp;
  g.aexp = aexp;
  g.sigma_m = one_m;
  estimate_in(bm, nant, layers, DN_NLAYER_LIMIT, g.bm);
  for (int b = 0; b < 16; b++) {
    g.inv_bexp[b / 4][b % 4] = dn_sext(inv_bexp[b], 10);
    for (int e = 0; e < 8; e++) {
      g.inv_blk[b / 4][b % 4][e] = dn_sext(inv_blk[8 * b + e], DN_MANT_W);
    }
  }

  *flags = (int)dn_filter_irc(nant, layers, &g);
  for (int l = 0; l < DN_NLAYER_LIMIT; l++) {
    wexp[l] = g.wexp[l];
    sinr[l] = (int)g.sinr[l];
    for (int k = 0; k < DN_NANT_LIMIT; k++) {
      w[2 * (l * 32 + k)] = g.w[l][k][0];
      w[2 * (l * 32 + k) + 1] = g.w[l][k][1];
    }
  }
}

#ifdef __cplusplus
}
#endif
