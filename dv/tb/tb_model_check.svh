// Scoreboard driven by the C transaction model

class tb_model_check;
  tb_run_state state;
  virtual tb_axil_if axil;
  virtual tb_axis_if smp;
  virtual tb_axis_if est;
  virtual tb_axis_if out;
  virtual tb_ctl_if ctl;

  // Write halves seen so far and responses owed
  bit aw_seen;
  bit w_seen;
  logic [11:0] aw_addr;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  int bresp_due[$];
  int rresp_due[$];
  int rdata_due[$];
  int rknown_due[$];
  int raddr_due[$];
  longint rcycle_due[$];
  int read_data[int];
  int read_known[int];
  bit abort_accepted;

  longint exact;
  longint ambiguous;
  longint epoch_checks;
  longint either;
  int ambiguous_by_slot[int];

  function new(tb_run_state state, virtual tb_ctl_if ctl, virtual tb_axil_if axil,
               virtual tb_axis_if smp, virtual tb_axis_if est, virtual tb_axis_if out, int nant,
               int nlayer, int nrb_max);
    this.state = state;
    this.ctl   = ctl;
    this.axil  = axil;
    this.smp   = smp;
    this.est   = est;
    this.out   = out;
    void'(dn_m_init(nant, nlayer, nrb_max));
  endfunction

  function void reset();
    dn_m_reset();
    aw_seen = 1'b0;
    w_seen  = 1'b0;
    bresp_due.delete();
    rresp_due.delete();
    rdata_due.delete();
    rknown_due.delete();
    raddr_due.delete();
    rcycle_due.delete();
    read_data.delete();
    read_known.delete();
  endfunction

  function void model_ok(int rc, string what);
    state.check(rc != DN_M_ERROR && dn_m_errors() == 0, $sformatf(
                "model rejected %s: %s", what, dn_m_message()));
  endfunction

  // Feed one edge to the model in its required order
  function void sample (longint cycle);
    int words[16];
    int data, known, rc;

    // Register reads, then writes
    abort_accepted = 1'b0;
    if (axil.arvalid && axil.arready) begin
      rresp_due.push_back(dn_m_axil_read(cycle, int'(axil.araddr), data, known));
      rdata_due.push_back(data);
      rknown_due.push_back(known);
      raddr_due.push_back(int'(axil.araddr));
      rcycle_due.push_back(cycle);
      read_data[int'(axil.araddr)] = data;
      read_known[int'(axil.araddr)] = known;
    end
    if (axil.awvalid && axil.awready) begin
      aw_seen = 1'b1;
      aw_addr = axil.awaddr;
    end
    if (axil.wvalid && axil.wready) begin
      w_seen = 1'b1;
      w_data = axil.wdata;
      w_strb = axil.wstrb;
    end
    if (aw_seen && w_seen) begin
      rc = dn_m_axil_write(cycle, int'(aw_addr), int'(w_data), int'(w_strb));
      model_ok(0, "a register write");
      bresp_due.push_back(rc);
      abort_accepted = aw_addr == REG_ABORT && w_data[0] && w_strb[0] && rc == int'(AXI_OKAY);
      aw_seen = 1'b0;
      w_seen = 1'b0;
    end

    // Estimate beats, the strobe, then sample beats, so that an RE ending in a boundary cycle
    // meets the new contexts
    if (est.tvalid && est.tready) begin
      foreach (words[i]) words[i] = int'(est.tdata[32*i+:32]);
      rc = dn_m_est_beat(cycle, words, int'(est.tlast), int'(est.tuser[31:0]));
      state.check(rc != DN_M_EARLY, $sformatf(
                  "estimate beat of slot %0d accepted before its slot began", est.tuser[7:0]));
      model_ok(rc, "an estimate beat");
    end
    if (ctl.sym_strobe) dn_m_strobe(cycle, int'(ctl.sym_index), int'(ctl.slot_num));
    if (smp.tvalid && smp.tready) begin
      foreach (words[i]) words[i] = int'(smp.tdata[32*i+:32]);
      model_ok(dn_m_smp_beat(cycle, words, int'(smp.tlast), int'(smp.tuser[15:0])),
               "a sample beat");
    end
    if (out.tvalid && out.tready) check_out(cycle);
    if (smp.tvalid && !smp.tready && !state.in_reset) dn_m_smp_stall(cycle);

    // Responses
    if (axil.bvalid && axil.bready) begin
      state.check(bresp_due.size() > 0, "write response with no write");
      if (bresp_due.size() > 0) begin
        int want = bresp_due.pop_front();
        state.check(int'(axil.bresp) == want, $sformatf(
                    "bresp %0d, model expects %0d", axil.bresp, want));
      end
    end
    if (axil.rvalid && axil.rready) begin
      int want_resp, want_data, mask, addr;
      longint accepted;
      state.check(rresp_due.size() > 0, "read response with no read");
      want_resp = rresp_due.pop_front();
      want_data = rdata_due.pop_front();
      mask = rknown_due.pop_front();
      addr = raddr_due.pop_front();
      accepted = rcycle_due.pop_front();

      // An ABORT read of 0 that the model left open places the completion for it
      if (addr == int'(REG_ABORT) && !mask[0] && !axil.rdata[0]) dn_m_abort_done(accepted);
      state.check(int'(axil.rresp) == want_resp, $sformatf(
                  "rresp %0d, model expects %0d", axil.rresp, want_resp));
      state.check(
          (axil.rdata & mask) == (want_data & mask), $sformatf(
          "rdata 0x%08h, model expects 0x%08h under mask 0x%08h", axil.rdata, want_data, mask));
    end
  endfunction

  function void check_epoch(longint cycle);
    int want = dn_m_active_epoch(cycle);
    epoch_checks++;
    state.check(int'(ctl.active_epoch) == want, $sformatf(
                "active_epoch %0d, model expects %0d", ctl.active_epoch, want));
  endfunction

  function void check_out(longint cycle);
    int data[8];
    int user[5];
    int mask[5];
    int last;
    logic [255:0] want_data;
    logic [159:0] want_user;
    logic [159:0] user_mask;
    int kind = dn_m_out_next(cycle, data, last, user, mask);
    dn_out_user_t got = dn_out_user_t'(out.tuser);

    // Either outcome is allowed, so the beat tells the model which one the block took
    if (kind == DN_M_OUT_EITHER) begin
      either++;
      kind = dn_m_out_resolve(int'(got.flags), data, last, user, mask);
    end

    // The output return codes are not error codes, so only the model's own error count is read
    model_ok(0, "an output beat");
    state.check(kind != DN_M_OUT_NONE, "output beat that the model does not expect");
    foreach (data[i]) want_data[32*i+:32] = data[i];
    foreach (user[i]) begin
      want_user[32*i+:32] = user[i];
      user_mask[32*i+:32] = mask[i];
    end
    state.check((out.tuser & user_mask) == (want_user & user_mask), $sformatf(
                "model: tuser\n  got  %h\n  want %h\n  mask %h", out.tuser, want_user, user_mask));
    if (kind == DN_M_OUT_EXACT) begin
      exact++;
      state.check(out.tdata[255:0] == want_data, $sformatf(
                  "model: data\n  got  %h\n  want %h", out.tdata[255:0], want_data));
      if (last >= 0) begin
        state.check(int'(out.tlast) == last, $sformatf(
                    "model: tlast %0d, expected %0d", out.tlast, last));
      end
    end else begin
      ambiguous++;
      if (ambiguous_by_slot.exists(int'(got.slot))) ambiguous_by_slot[int'(got.slot)]++;
      else ambiguous_by_slot[int'(got.slot)] = 1;
    end
  endfunction

  // Compare counters once nothing is in flight
  function void settle(longint cycle);
    dn_m_settle(cycle);
  endfunction

  // Compare a counter read with the model's value in the cycle the read was accepted, and return
  // 0 when the model leaves it open
  function bit check_counter(int index, logic [31:0] value);
    int addr = int'(REG_CTR_BASE) + 4 * index;
    int known = read_known.exists(addr) ? read_known[addr] : 0;
    int want = read_data.exists(addr) ? read_data[addr] : 0;
    if (known == 0) return 1'b0;
    state.check(value == want, $sformatf(
                "counter %0d is %0d, model expects %0d", index, value, want));
    return 1'b1;
  endfunction
endclass
