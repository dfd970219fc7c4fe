// Covariance entries for the IRC unit tests

// Include this inside a bench module that has rand32(). The entry is a rank-limited
// interference covariance plus white noise, scaled to 16-bit mantissas, in the beat layout of
// the estimate stream: raw[16 * beat + lane], the antenna exponents in beat 0.

// Draw one covariance entry. The antenna exponents are drawn from exp_low to exp_high, and a
// rank of 0 leaves only the noise.
function automatic void draw_covariance(input int nant, input int rank, input int amplitude,
                                        input int noise, input int exp_low, input int exp_high,
                                        output int raw[544]);
  longint cov_re[32][32];
  longint cov_im[32][32];
  int source_re[4][32];
  int source_im[4][32];
  longint largest;
  int shift;
  int entry;

  for (int i = 0; i < 544; i++) begin
    raw[i] = 0;
  end

  // Interference sources
  for (int s = 0; s < 4; s++) begin
    for (int k = 0; k < 32; k++) begin
      source_re[s][k] = int'($signed(16'(rand32()))) >>> (15 - amplitude);
      source_im[s][k] = int'($signed(16'(rand32()))) >>> (15 - amplitude);
    end
  end

  // R = sum over sources of a a^H, plus the noise on the diagonal
  largest = 0;
  for (int i = 0; i < nant; i++) begin
    for (int j = i; j < nant; j++) begin
      cov_re[i][j] = 0;
      cov_im[i][j] = 0;
      for (int s = 0; s < rank; s++) begin
        cov_re[i][j] += longint'(source_re[s][i]) * source_re[s][j] +
              longint'(source_im[s][i]) * source_im[s][j];
        cov_im[i][j] += longint'(source_im[s][i]) * source_re[s][j] -
              longint'(source_re[s][i]) * source_im[s][j];
      end
      if (i == j) begin
        cov_re[i][j] += longint'(noise);
        cov_im[i][j] = 0;
      end
      if (cov_re[i][j] > largest) largest = cov_re[i][j];
      if (-cov_re[i][j] > largest) largest = -cov_re[i][j];
      if (cov_im[i][j] > largest) largest = cov_im[i][j];
      if (-cov_im[i][j] > largest) largest = -cov_im[i][j];
    end
  end

  // Scale to 16 bits
  shift = 0;
  while ((largest >>> shift) > 32767) shift++;

  // Header beat of antenna exponents
  for (int k = 0; k < nant; k++) begin
    int d;
    d = exp_low + int'(rand32() % 32'(exp_high - exp_low + 1));
    raw[k/2] |= (d & 31) << (16 * (k % 2));
  end

  // Upper triangle, row by row
  entry = 0;
  for (int i = 0; i < nant; i++) begin
    for (int j = i; j < nant; j++) begin
      raw[16+entry] = {16'(cov_im[i][j] >>> shift), 16'(cov_re[i][j] >>> shift)};
      entry++;
    end
  end
endfunction
