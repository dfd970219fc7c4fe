// Dunite-MMSE reference arithmetic

#ifndef DN_ARITH_H
#define DN_ARITH_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

__extension__ typedef __int128 dn_wide_t;

// Formats
#define DN_NANT_LIMIT 32
#define DN_NLAYER_LIMIT 8
#define DN_MANT_W 24
#define DN_WGT_W 18
#define DN_OUT_W 16
#define DN_BEXP_MIN (-512)
#define DN_BEXP_MAX 511
#define DN_WEXP_MIN (-128)
#define DN_WEXP_MAX 127
#define DN_RECIP_SEEDS 64

// Granule flags, bit 0 and bit 7 as in the bank
#define DN_GFLAG_NEAR_SINGULAR 0x1u
#define DN_GFLAG_COV_MISSING 0x80u
#define DN_GFLAG_BAD_ARGS 0x40000000u

// Covariance formats
#define DN_COV_LANES 16
#define DN_COV_BEATS_LIMIT 34
#define DN_COV_WORDS (DN_COV_LANES * DN_COV_BEATS_LIMIT)
#define DN_DEXP_W 5
#define DN_CSH_W 8
#define DN_QEXP_W 10
#define DN_UEXP_W 10
#define DN_RSQRT_W 25
#define DN_RSQRT_EXP_W 5
#define DN_VGEXP_W 8
#define DN_WHT_W 16
#define DN_RSQRT_SEED_FIRST 32
#define DN_RSQRT_SEED_LAST 127

// Helpers
int dn_bitlen(dn_wide_t v);
dn_wide_t dn_rhaz(dn_wide_t x, int k);
dn_wide_t dn_trunc(dn_wide_t x, int k);
dn_wide_t dn_sat(dn_wide_t x, int width);
int dn_rsb16(int x);
int dn_sext(int64_t x, int width);
int dn_blocknorm(dn_wide_t *values, int count, int width);

// Reciprocal
uint32_t dn_recip_seed(int index);
uint32_t dn_recip(uint32_t x);

// Inverter units, 2x2 blocks as {re00, im00, re01, im01, re10, im10, re11, im11}
#define DN_OP_HERM 1
#define DN_OP_NEG 2

int dn_inv2(int32_t a, int32_t b_re, int32_t b_im, int32_t d, int exponent,
            uint32_t floor_reg, int32_t out[4], int *out_exponent);
void dn_mul2(const int32_t x[8], int x_exp, int x_op, const int32_t y[8], int y_exp,
             int y_op, int32_t z[8], int *z_exp);
void dn_add2(const int32_t x[8], int x_exp, int x_sign, const int32_t y[8], int y_exp,
             int y_sign, const int32_t w[8], int w_exp, int w_sign, int32_t z[8],
             int *z_exp);

// Block handed to one INV2 of the inverter program. block_det is a d - |b|^2 of
// the block as handed, det the value that INV2 compares with its floor, after
// raising a and d to the floor mantissa.
#define DN_INV2_LIMIT 4

typedef struct {
  int32_t a;
  int32_t d;
  int64_t block_det;
  int64_t det;
  int exponent;
  int flag;
} dn_pivot_t;

// One granule through ingress, gram, inverter and filter
typedef struct {
  int hexp;
  int32_t hn[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2];
  int32_t a24[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT][2];
  int aexp;
  uint32_t sigma_m;
  int psize;
  int inv2_count;
  dn_pivot_t inv2[DN_INV2_LIMIT];
  int32_t inv_blk[DN_NLAYER_LIMIT / 2][DN_NLAYER_LIMIT / 2][8];
  int inv_bexp[DN_NLAYER_LIMIT / 2][DN_NLAYER_LIMIT / 2];
  int32_t inv[DN_NLAYER_LIMIT][DN_NLAYER_LIMIT][2];
  int row_exp[DN_NLAYER_LIMIT];
  int32_t w[DN_NLAYER_LIMIT][DN_NANT_LIMIT][2];
  int wexp[DN_NLAYER_LIMIT];
  uint32_t sinr[DN_NLAYER_LIMIT];
  uint32_t flags;

  // IRC granule only: sigma_m above holds one_m, and bm the whitened estimate
  int irc;
  int32_t bm[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2];
  int sb;
  int uexp;
} dn_granule_t;

uint32_t dn_granule(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                    uint32_t det_floor, const int32_t *h, dn_granule_t *out);

// Inverter program on the padded a24, upper blocks into inv_blk and inv_bexp,
// and the block of each INV2 in program order into inv2 (1, 2 or 4 of them at
// P = 2, 4 and 8). The last one is the innermost Schur complement.
uint32_t dn_invert(dn_granule_t *g, uint32_t det_floor);

// Filter from hexp, hn, aexp, sigma_m, inv_blk and inv_bexp; fills inv with the
// aligned rows, row_exp, w, wexp and sinr
uint32_t dn_filter(int nant, int layers, dn_granule_t *g);

// Interference-rejection combining

// One covariance group, matrices indexed [i][j] with I and Q last. x is full
// Hermitian, l and v are lower triangular, q is the upper triangle only.
typedef struct {
  int nant;
  uint32_t ant_mask;
  int dexp[DN_NANT_LIMIT];
  int32_t m[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  int csh;
  int32_t x[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  int64_t pivot[DN_NANT_LIMIT];
  uint32_t rsqrt[DN_NANT_LIMIT];
  int rsqrt_exp[DN_NANT_LIMIT];
  int32_t l[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  int gv;
  int32_t v[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  int sq;
  int32_t q[DN_NANT_LIMIT][DN_NANT_LIMIT][2];
  int qexp;
  int floored;
  int clamped;
  int singular;
} dn_cov_t;

// Beats of one covariance entry, header included
int dn_cov_beats(int nant);

// Exponents and upper triangle of M from raw entry beats, raw[16 * beat + lane]
void dn_cov_unpack(int nant, const uint32_t *raw, int dexp[DN_NANT_LIMIT],
                   int32_t m[DN_NANT_LIMIT][DN_NANT_LIMIT][2]);

// Reciprocal square root: y with P (y 2^(-35 - e))^2 close to 1, for P >= 2^21
uint32_t dn_rsqrt_seed(int index);
uint32_t dn_rsqrt(int64_t p, int *exponent);

// Load, factor and invert the covariance of one group. Returns
// DN_GFLAG_NEAR_SINGULAR when the group is flagged.
uint32_t dn_cov_invert(int nant, uint32_t ant_mask, uint32_t noise_var, uint32_t det_floor,
                       const uint32_t *raw, dn_cov_t *out);

// Largest |Xd Qd - I| entry of a group and the 2-norm condition number of Xd
double dn_cov_residual(const dn_cov_t *cov, double *kappa);

// Whiten a normalized estimate hn[k][l] with Qm (upper triangle), returning
// uexp = 2 s - sb - qexp
int dn_whiten(int nant, int nlayer, const int32_t q[DN_NANT_LIMIT][DN_NANT_LIMIT][2], int qexp,
              const int32_t hn[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2], int hexp,
              int32_t bm[DN_NANT_LIMIT][DN_NLAYER_LIMIT][2], int *sb);

// One IRC granule through ingress, whitening, gram, inverter and filter. A
// missing group gives bm = 0 and uexp = 0, flags COV_MISSING alone and SINR 0.
// cov_singular adds NEAR_SINGULAR from the group.
uint32_t dn_granule_irc(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t det_floor,
                        const int32_t *h, const int32_t q[DN_NANT_LIMIT][DN_NANT_LIMIT][2],
                        int qexp, int cov_singular, int cov_missing, dn_granule_t *out);

// IRC filter from hexp, bm, aexp, sigma_m (one_m), inv_blk and inv_bexp
uint32_t dn_filter_irc(int nant, int layers, dn_granule_t *g);

// Largest |A24 Minv - I| entry over the first layers rows and columns, with the
// 2-norm condition number of the padded A24. Minv is assembled from inv_blk and
// inv_bexp as the filter reads them.
double dn_inverse_residual(int layers, dn_granule_t *g, double *kappa);

// Weights at [2 * (l * 32 + k)], outputs at [2 * l], real part first
void dn_equalize(int nant, int layers, const int32_t *w, const int *wexp, int out_shift,
                 const int32_t *y, int32_t *out);

// Double-precision unbiased MMSE on the same masked estimates. A singular A
// (noise_var 0 with a rank-deficient H) leaves every output at zero. A layer
// with a gain at or below 1e-12 gets zero weights and SINR. SINR is +inf when
// noise_var is 0 or the gain is not below 1.
#define DN_DFLAG_SINGULAR 0x1u
#define DN_DFLAG_ZERO_GAIN 0x2u
#define DN_DFLAG_NOISELESS 0x4u

typedef struct {
  double w[DN_NLAYER_LIMIT][DN_NANT_LIMIT][2];
  double beta[DN_NLAYER_LIMIT];
  double sinr[DN_NLAYER_LIMIT];
  uint32_t flags;
} dn_dgranule_t;

uint32_t dn_dgranule(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                     const int32_t *h, dn_dgranule_t *out);

void dn_dequalize(int nant, int layers, const dn_dgranule_t *granule, const int32_t *y,
                  double out[DN_NLAYER_LIMIT][2]);

// Double-precision loaded covariance Rl = R + noise_var I from a raw entry,
// masked antennas as the identity, [i][j] with real part first
void dn_dcov_loaded(int nant, uint32_t ant_mask, uint32_t noise_var, const uint32_t *raw,
                    double rl[DN_NANT_LIMIT][DN_NANT_LIMIT][2]);

// Double-precision unbiased MMSE-IRC, (H^H Rl^-1 H + I)^-1 H^H Rl^-1, on the
// same masked estimates. Flags as dn_dgranule, singular also for a singular Rl.
uint32_t dn_dgranule_irc(int nant, int nlayer, int layers, uint32_t ant_mask,
                         const double rl[DN_NANT_LIMIT][DN_NANT_LIMIT][2], const int32_t *h,
                         dn_dgranule_t *out);

// Flat entry points for ctypes and DPI-C, weights at [2 * (l * 32 + k)]
uint32_t dn_d_granule(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                      const int32_t *h, double *w, double *beta, double *sinr);
void dn_d_equalize(int nant, int layers, const double *w, const int32_t *y, double *out);
uint32_t dn_d_granule_irc(int nant, int nlayer, int layers, uint32_t ant_mask, uint32_t noise_var,
                          const uint32_t *raw, const int32_t *h, double *w, double *beta,
                          double *sinr);

#ifdef __cplusplus
}
#endif

#endif
