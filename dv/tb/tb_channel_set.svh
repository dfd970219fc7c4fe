// Channel set read from a case file

class tb_channel_set;
  localparam int MANTISSA_MAX = 32767;
  localparam int EXP_MIN = -16;
  localparam int EXP_MAX = 15;

  string path;
  int nant;
  int layers;
  int unsigned ant_mask;
  int unsigned noise_var;
  int granules;
  int res_per_granule;
  int qam;
  int snr_db;
  int cond_db;
  int kind;
  int h[$][];
  int y[$][];

  // Symbols sent, I and Q per layer at unit power, one row per stored RE
  real s[$][];

  // Interference sets only
  bit irc;
  int group_prbs;
  int interferers;
  int inr_db;
  int residuals_per_prb;
  int hot_antenna;
  int resid[$][];

  function new(string path);
    this.path = path;
  endfunction

  function int group_count();
    return (granules + group_prbs - 1) / group_prbs;
  endfunction

  function int group_granules(int grp);
    int left = granules - grp * group_prbs;
    return (left < group_prbs) ? left : group_prbs;
  endfunction

  // Read count integers into a new row, or return 0
  function bit read_row(int fd, int count, int width, output int row[]);
    int value;
    row = new[width];
    foreach (row[i]) row[i] = 0;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d", value) != 1) return 1'b0;
      row[i] = value;
    end
    return 1'b1;
  endfunction

  // Read one granule: the estimate, then its stored REs with their symbols
  function bit read_granule(int fd, int nlayer);
    int flat[];
    int hg[] = new[512];
    real scale = (qam == 4) ? $sqrt(2.0) : $sqrt(10.0);
    if (!read_row(fd, 2 * nant * layers, 2 * nant * layers, flat)) return 1'b0;
    foreach (hg[i]) hg[i] = 0;
    for (int k = 0; k < nant; k++) begin
      for (int l = 0; l < layers; l++) begin
        hg[2*(k*nlayer+l)]   = flat[2*(k*layers+l)];
        hg[2*(k*nlayer+l)+1] = flat[2*(k*layers+l)+1];
      end
    end
    h.push_back(hg);
    for (int r = 0; r < res_per_granule; r++) begin
      int  row[];
      int  yr [] = new[64];
      real sr [] = new[2 * layers];
      if (!read_row(fd, 2 * nant + 2 * layers, 2 * nant + 2 * layers, row)) return 1'b0;
      foreach (yr[i]) yr[i] = (i < 2 * nant) ? row[i] : 0;
      foreach (sr[i]) sr[i] = $itor(row[2*nant+i]) / scale;
      y.push_back(yr);
      s.push_back(sr);
    end
    return 1'b1;
  endfunction

  // Return 0 when the file is missing or malformed
  function bit load(int nlayer);
    int fd;
    int h_rms;
    int fields;
    string line;
    bit ok = 1'b1;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    void'($fgets(line, fd));
    void'($fgets(line, fd));
    fields = $sscanf(
        line,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        nant,
        layers,
        ant_mask,
        noise_var,
        granules,
        res_per_granule,
        qam,
        h_rms,
        snr_db,
        cond_db,
        kind,
        group_prbs,
        interferers,
        inr_db,
        residuals_per_prb,
        hot_antenna
    );

    // A channel set of gen_channels.py has the first eleven fields only
    if (fields != 16) begin
      fields = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d",
          nant,
          layers,
          ant_mask,
          noise_var,
          granules,
          res_per_granule,
          qam,
          h_rms,
          snr_db,
          cond_db,
          kind
      );
    end
    if (fields != 11 && fields != 16) begin
      $fclose(fd);
      return 1'b0;
    end
    irc = (fields == 16);
    if (!irc) begin
      group_prbs = granules;
      residuals_per_prb = 0;
      hot_antenna = -1;
    end

    // Each covariance group holds its residuals and then its granules
    for (int grp = 0; grp < group_count() && ok; grp++) begin
      for (int r = 0; r < group_granules(grp) * residuals_per_prb && ok; r++) begin
        int row[];
        ok = read_row(fd, 2 * nant, 2 * nant, row);
        resid.push_back(row);
      end
      for (int g = 0; g < group_granules(grp) && ok; g++) ok = read_granule(fd, nlayer);
    end
    $fclose(fd);
    return ok;
  endfunction

  // Sample covariance of a group, the mean of r r^H over its residuals, at r[2 * (32 i + j)]
  function void covariance(int grp, output real r[2048]);
    int first = grp * group_prbs * residuals_per_prb;
    int count = group_granules(grp) * residuals_per_prb;
    foreach (r[i]) r[i] = 0.0;
    for (int n = first; n < first + count; n++) begin
      for (int i = 0; i < nant; i++) begin
        for (int j = 0; j < nant; j++) begin
          real ai = $itor(resid[n][2*i]);
          real bi = $itor(resid[n][2*i+1]);
          real aj = $itor(resid[n][2*j]);
          real bj = $itor(resid[n][2*j+1]);
          r[2*(32*i+j)] += ai * aj + bi * bj;
          r[2*(32*i+j)+1] += bi * aj - ai * bj;
        end
      end
    end
    foreach (r[i]) r[i] /= $itor(count);
  endfunction

  // Covariance entry of R as D M D, raw[16 * beat + lane] as on the wire
  static function void encode_entry(int nant, real r[2048], output int raw[544],
                                    output real carried[2048]);
    int dexp[32];
    foreach (raw[i]) raw[i] = 0;
    foreach (carried[i]) carried[i] = 0.0;

    // Pick each exponent to bring the diagonal within the 16-bit mantissa
    for (int k = 0; k < nant; k++) begin
      real power = (r[2*(33*k)] > 0.0) ? r[2*(33*k)] : 0.0;
      dexp[k] = EXP_MIN;
      while (dexp[k] < EXP_MAX && power * 2.0 ** (-2 * dexp[k]) > MANTISSA_MAX) dexp[k]++;
      raw[k/2] |= (dexp[k] & 31) << (16 * (k % 2));
    end

    // Round the upper triangle of M in row-major order
    for (int i = 0; i < nant; i++) begin
      for (int j = i; j < nant; j++) begin
        real scale = 2.0 ** (-(dexp[i] + dexp[j]));
        int  e = i * nant - i * (i - 1) / 2 + (j - i);
        int  re = clip(r[2*(32*i+j)] * scale);
        int  im = (i == j) ? 0 : clip(r[2*(32*i+j)+1] * scale);
        raw[16+e] = (re & 32'hffff) | ((im & 32'hffff) << 16);
        carried[2*(32*i+j)] = $itor(re) / scale;
        carried[2*(32*i+j)+1] = $itor(im) / scale;
        carried[2*(32*j+i)] = $itor(re) / scale;
        carried[2*(32*j+i)+1] = -$itor(im) / scale;
      end
    end
  endfunction

  static function int clip(real value);
    int rounded = $rtoi((value < 0.0) ? value - 0.5 : value + 0.5);
    if (rounded > MANTISSA_MAX) return MANTISSA_MAX;
    if (rounded < -MANTISSA_MAX) return -MANTISSA_MAX;
    return rounded;
  endfunction
endclass
