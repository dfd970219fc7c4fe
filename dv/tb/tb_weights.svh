// Weights of one granule from the model

class tb_weights;
  int w[512];
  int wexp[8];
  int sinr[8];
  int flags;
  int hexp;
  int aexp;
  real dw[512];
  real dbeta[8];
  real dsinr[8];
  int dflags;

  // IRC granule whose group was missing
  bit cov_missing;

  // Inverse of a covariance group held at its list position
  bit cov_entry;
  int q[2048];
  int qexp;
  int singular;
endclass
