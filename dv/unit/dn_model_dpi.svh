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

`endif
