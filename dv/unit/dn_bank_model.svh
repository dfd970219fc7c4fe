// Weight bank model of the equalizer benches

// Include this inside a bench module that has NANT, NLAYER, E, NGRAN and bank_bus. The
// bench fills the weights and applies the acquire and release handshake itself, and keeps
// b_expired low where it never expires a bank.

  int w_re[2][NGRAN][NLAYER][NANT];
  int w_im[2][NGRAN][NLAYER][NANT];
  int g_wexp[2][NGRAN][NLAYER];
  int g_sinr[2][NGRAN][NLAYER];
  logic [FLAG_W-1:0] g_flags[2][NGRAN];
  bit g_present[2][NGRAN];

  logic [1:0][1:0] b_state;
  logic [1:0][SLOT_W-1:0] b_slot;
  logic [1:0][EPOCH_W-1:0] b_epoch;
  logic [1:0] b_expired;

  assign bank_bus.state = b_state;
  assign bank_bus.slot = b_slot;
  assign bank_bus.epoch = b_epoch;
  assign bank_bus.expired = b_expired;
  assign bank_bus.acq_gnt = bank_bus.acq_req && (b_state[bank_bus.acq_bank] == BANK_READY)
      && !b_expired[bank_bus.acq_bank];

  localparam int RD_LAT = bank_bus.RD_LAT;

  logic [RD_LAT-1:0] rd_v;
  int rd_b[RD_LAT];
  int rd_g[RD_LAT];
  int rd_w[RD_LAT];

  // Carry each read through the RAM latency
  always @(posedge clk) begin
    for (int s = RD_LAT - 1; s > 0; s--) begin
      rd_v[s] <= rd_v[s-1];
      rd_b[s] <= rd_b[s-1];
      rd_g[s] <= rd_g[s-1];
      rd_w[s] <= rd_w[s-1];
    end
    rd_v[0] <= rst_n && bank_bus.rd_en;
    rd_b[0] <= int'(bank_bus.rd_bank);
    rd_g[0] <= int'(bank_bus.rd_gidx);
    rd_w[0] <= int'(bank_bus.rd_word);
  end

  // Return the addressed word RD_LAT cycles after the read
  int rd_ant;
  always_comb begin
    rd_ant = 0;
    bank_bus.rd_wgt = '1;
    bank_bus.rd_wexp = '1;
    bank_bus.rd_sinr = '1;
    bank_bus.rd_flags = '1;
    bank_bus.rd_present = 1'b0;
    if (rd_v[RD_LAT-1]) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int k = 0; k < E; k++) begin
          rd_ant = rd_w[RD_LAT-1] * E + k;
          bank_bus.rd_wgt[l][k] = {
            WGT_W'(w_im[rd_b[RD_LAT-1]][rd_g[RD_LAT-1]][l][rd_ant]),
            WGT_W'(w_re[rd_b[RD_LAT-1]][rd_g[RD_LAT-1]][l][rd_ant])
          };
        end
        bank_bus.rd_wexp[l] = WEXP_W'(g_wexp[rd_b[RD_LAT-1]][rd_g[RD_LAT-1]][l]);
        bank_bus.rd_sinr[l] = SINR_W'(g_sinr[rd_b[RD_LAT-1]][rd_g[RD_LAT-1]][l]);
      end
      bank_bus.rd_flags   = g_flags[rd_b[RD_LAT-1]][rd_g[RD_LAT-1]];
      bank_bus.rd_present = g_present[rd_b[RD_LAT-1]][rd_g[RD_LAT-1]];
    end
  end
