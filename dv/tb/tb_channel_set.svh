// Channel set read from a case file

class tb_channel_set;
  string path;
  int nant;
  int layers;
  int unsigned ant_mask;
  int unsigned noise_var;
  int granules;
  int res_per_granule;
  int snr_db;
  int cond_db;
  int kind;
  int h[$][];
  int y[$][];

  function new(string path);
    this.path = path;
  endfunction

  // Return 0 when the file is missing or malformed
  function bit load(int nlayer);
    int fd;
    int qam, h_rms;
    string comment;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    void'($fgets(comment, fd));
    if ($fscanf(
            fd,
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
        ) != 11) begin
      $fclose(fd);
      return 1'b0;
    end
    for (int g = 0; g < granules; g++) begin
      int hg[] = new[512];
      foreach (hg[i]) hg[i] = 0;
      for (int k = 0; k < nant; k++) begin
        for (int l = 0; l < layers; l++) begin
          for (int c = 0; c < 2; c++) begin
            if ($fscanf(fd, "%d", value) != 1) begin
              $fclose(fd);
              return 1'b0;
            end
            hg[2*(k*nlayer+l)+c] = value;
          end
        end
      end
      h.push_back(hg);
      for (int r = 0; r < res_per_granule; r++) begin
        int yr[] = new[64];
        foreach (yr[i]) yr[i] = 0;
        for (int i = 0; i < 2 * nant + 2 * layers; i++) begin
          if ($fscanf(fd, "%d", value) != 1) begin
            $fclose(fd);
            return 1'b0;
          end
          if (i < 2 * nant) yr[i] = value;
        end
        y.push_back(yr);
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction
endclass
