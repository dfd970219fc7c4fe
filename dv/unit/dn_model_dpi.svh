// C model functions for the unit benches

`ifndef DN_MODEL_DPI_SVH
`define DN_MODEL_DPI_SVH

// Whole granule
import "DPI-C" function void dn_c_granule(
  input int nant,
  input int nlayer,
  input int layers,
  input int unsigned mask,
  input int unsigned noise_var,
  input int unsigned det_floor,
  input int h[512],
  output int hexp,
  output int a24[128],
  output int aexp,
  output int sigma_m,
  output int inv_blk[128],
  output int inv_bexp[16],
  output int w[512],
  output int wexp[8],
  output int sinr[8],
  output int flags
);

// Inverter steps
import "DPI-C" function void dn_c_inv2(
  input int a,
  input int br,
  input int bi,
  input int d,
  input int e,
  input int unsigned floor_reg,
  output int oa,
  output int obr,
  output int obi,
  output int od,
  output int eo,
  output int flag
);

import "DPI-C" function void dn_c_mul2(
  input int x[8],
  input int xe,
  input int opx,
  input int y[8],
  input int ye,
  input int opy,
  output int z[8],
  output int ze
);

import "DPI-C" function void dn_c_add2(
  input int x[8],
  input int xe,
  input int sx,
  input int y[8],
  input int ye,
  input int sy,
  input int w[8],
  input int we,
  input int sw,
  output int z[8],
  output int ze
);

// Filter
import "DPI-C" function void dn_c_filter(
  input int nant,
  input int layers,
  input int hn[512],
  input int hexp,
  input int inv_blk[128],
  input int inv_bexp[16],
  input int aexp,
  input int unsigned sigma_m,
  output int w[512],
  output int wexp[8],
  output int sinr[8],
  output int flags
);

// Equalizer
import "DPI-C" function void dn_c_equalize(
  input int nant,
  input int layers,
  input int w[512],
  input int wexp[8],
  input int out_shift,
  input int y[64],
  output int out[16]
);

// Covariance inverse of one group. raw[16 * b + j] is lane j of entry beat b as
// on the wire, I in bits 15:0 and Q in 31:16, beat 0 the exponent header. q holds
// Qm[i][j] for i <= j, I at q[2 * (32 * i + j)] and Q at q[2 * (32 * i + j) + 1],
// and 0 elsewhere. csh is the shift c. A det_floor that a commit rejects (0 or at
// least 2^23) or nant outside 1 to 32 gives every output 0.
import "DPI-C" function void dn_c_cov_invert(
  input int nant,
  input int unsigned mask,
  input int unsigned noise_var,
  input int unsigned det_floor,
  input int raw[544],
  output int csh,
  output int q[2048],
  output int qexp,
  output int singular
);

// Intermediate values of one group in the indexing of q: x full Hermitian, l and
// v (Vm) lower triangular, y and e the rsqrt result of each column, pivot P[j]
// after the floor
import "DPI-C" function void dn_c_cov_detail(
  input int nant,
  input int unsigned mask,
  input int unsigned noise_var,
  input int unsigned det_floor,
  input int raw[544],
  output int x[2048],
  output int l[2048],
  output int y[32],
  output int e[32],
  output longint pivot[32],
  output int gv,
  output int v[2048],
  output int sq
);

// Whitening. hn and bm take the layout of h of dn_c_granule, entry
// e = antenna * nlayer + layer with I at [2 * e] and Q at [2 * e + 1]. q and qexp
// are as dn_c_cov_invert gives them, hexp is the block exponent s, and uexp is
// 2 s - sb - qexp.
import "DPI-C" function void dn_c_whiten(
  input int nant,
  input int nlayer,
  input int q[2048],
  input int qexp,
  input int hn[512],
  input int hexp,
  output int bm[512],
  output int sb,
  output int uexp
);

// Whole IRC granule. h and bm as in dn_c_whiten, the rest as in dn_c_granule,
// with one_m in place of sigma_m. A missing group gives bm 0, uexp 0, flags
// COV_MISSING (bit 7) alone and SINR 0.
import "DPI-C" function void dn_c_granule_irc(
  input int nant,
  input int nlayer,
  input int layers,
  input int unsigned mask,
  input int unsigned det_floor,
  input int h[512],
  input int q[2048],
  input int qexp,
  input int cov_singular,
  input int cov_missing,
  output int hexp,
  output int bm[512],
  output int sb,
  output int uexp,
  output int a24[128],
  output int aexp,
  output int one_m,
  output int inv_blk[128],
  output int inv_bexp[16],
  output int w[512],
  output int wexp[8],
  output int sinr[8],
  output int flags
);

// IRC filter. bm takes the layout of hn of dn_c_filter, entry
// antenna * 8 + layer, whatever the layer count.
import "DPI-C" function void dn_c_filter_irc(
  input int nant,
  input int layers,
  input int bm[512],
  input int hexp,
  input int inv_blk[128],
  input int inv_bexp[16],
  input int aexp,
  input int unsigned one_m,
  output int w[512],
  output int wexp[8],
  output int sinr[8],
  output int flags
);

`endif
