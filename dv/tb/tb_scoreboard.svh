// Output scoreboard against the C model

class tb_scoreboard;
  tb_run_state state;
  int nant;
  int nlayer;
  tb_slot_rec recs[$];
  tb_re_item expected[$];

  // Expected counter values, and the part of counter 9 still open
  longint ctr[TB_NCTR];
  longint cov_missing_out;

  // Output data and SINR of every RE while capture is set, under the capture value
  int capture;
  logic [383:0] captured[int][$];

  // Intake lead register as last written
  int intake_lead;

  // Let an RE at or past its deadline leave LATE without a plan, where a test leaves the
  // weight timing to the model
  bit late_open;

  // Granules near a timed close whose side no output RE has shown yet
  int either_open;
  longint either_total;

  // Latest abort and the REs that may still leave with their normal outcome
  longint abort_cycle;
  int grace_left;
  bit grace_open;

  // Test plans keyed by slot index
  bit plan_late[longint][int];
  bit plan_skip[longint][int];

  // Statistics
  longint outputs;
  longint res_accepted;
  longint other_epoch;
  longint aborted_mismatch;
  longint truncated_out;
  longint peak_occupancy;
  longint late_delay_min;
  longint late_delay_max;
  longint last_uncovered = -1000;
  longint last_out = -1;
  longint stalls_judged;
  longint expiry_late;
  longint expiry_normal;
  bit accuracy_on;
  real err_power[NALLOC];
  real ref_power[NALLOC];
  real sinr_err_max_db[NALLOC];
  int sinr_compared[NALLOC];
  int res_compared[NALLOC];

  function new(tb_run_state state, int nant, int nlayer);
    this.state  = state;
    this.nant   = nant;
    this.nlayer = nlayer;
    clear();
  endfunction

  function void clear();
    recs.delete();
    expected.delete();
    foreach (ctr[i]) ctr[i] = 0;
    res_accepted = 0;
    other_epoch = 0;
    aborted_mismatch = 0;
    truncated_out = 0;
    late_delay_min = -1;
    late_delay_max = -1;
    intake_lead = int'(LEAD_RESET);
    either_open = 0;
    either_total = 0;
    cov_missing_out = 0;
    capture = 0;
    captured.delete();
    abort_cycle = -1;
    grace_open = 1'b0;
  endfunction

  function void clear_counters();
    foreach (ctr[i]) ctr[i] = 0;
  endfunction

  // Abort the current and previous slots and every RE in the block that matched a context
  function void abort(longint cycle);
    for (int i = recs.size() - 1; i >= 0 && i >= recs.size() - 2; i--) begin
      // Keep the first abort of a slot, because it decided the granules that came after it
      if (recs[i].aborted) continue;
      recs[i].aborted = 1'b1;
      recs[i].abort_closed = 1'b0;
      recs[i].closed_at_abort = recs[i].intake_closed;
      recs[i].abort_cycle = cycle;
    end
    foreach (expected[i]) if (expected[i].rec != null) expected[i].aborted = 1'b1;
    abort_cycle = cycle;
    grace_left = 2;
    grace_open = 1'b1;
    $display("[%0d] abort of slots%s", cycle, aborted_slots());
  endfunction

  // Close the intakes of aborted slots in the cycle after the abort, marking nothing missing
  function void abort_close(longint cycle);
    foreach (recs[i]) begin
      if (recs[i].aborted && !recs[i].abort_closed && cycle > recs[i].abort_cycle) begin
        recs[i].abort_closed = 1'b1;
        recs[i].intake_closed = 1'b1;
      end
    end
  endfunction

  function string aborted_slots();
    string text = "";
    foreach (recs[i]) if (recs[i].aborted) text = {text, $sformatf(" %0d", recs[i].slot_num)};
    return text;
  endfunction

  function tb_slot_rec current();
    return (recs.size() > 0) ? recs[$] : null;
  endfunction

  function tb_slot_rec previous();
    return (recs.size() > 1) ? recs[$-1] : null;
  endfunction

  // Match a slot tag to the current or previous context
  function tb_slot_rec lookup(int slot_tag);
    tb_slot_rec cur = current();
    tb_slot_rec prev = previous();
    if (cur != null && cur.slot_num == slot_tag) return cur;
    if (prev != null && prev.slot_num == slot_tag) return prev;
    return null;
  endfunction

  // Current slot in a given cycle, if its record is still kept
  function tb_slot_rec current_at(longint cycle);
    tb_slot_rec found = null;
    foreach (recs[i]) if (recs[i].boundary < cycle) found = recs[i];
    return found;
  endfunction

  function tb_slot_rec rec_at(longint index);
    foreach (recs[i]) if (recs[i].index == index) return recs[i];
    return null;
  endfunction

  // Open a new slot context at a boundary
  function void boundary(longint index, int slot_num, int epoch, longint cycle, tb_slot_cfg cfg);
    tb_slot_rec rec = new(index, slot_num, epoch, cycle, cfg);
    abort_close(cycle);

    // Close and expire every slot whose number the new one passes by 2 or more, modulo 256
    foreach (recs[i]) begin
      if (recs[i].expired < 0 && (slot_num - recs[i].slot_num + 256) % 256 >= 2) begin
        close_rec(recs[i]);
        recs[i].timed_close = -1;
        recs[i].expired = cycle;
      end
    end
    if (plan_skip.exists(index)) begin
      foreach (plan_skip[index][p]) if (p < rec.nlist) rec.unplanned[p] = 1'b1;
    end
    if (plan_late.exists(index)) begin
      foreach (plan_late[index][s]) rec.late_sym[s] = 1'b1;
    end
    recs.push_back(rec);
    while (recs.size() > 4 && !in_use(recs[0])) void'(recs.pop_front());
  endfunction

  function bit in_use(tb_slot_rec rec);
    foreach (expected[i]) if (expected[i].rec == rec) return 1'b1;
    return 1'b0;
  endfunction

  // Earliest timed close of an intake, by the budget timer or by the intake lead. The lead close
  // comes no earlier than the first waiting RE of the symbol, and it wins a tie.
  function longint close_at(tb_slot_rec rec, output bit by_timer);
    longint at = -1;
    by_timer = 1'b0;
    if (rec.last_beat >= 0) begin
      at = rec.last_beat + rec.cfg.budget;
      by_timer = 1'b1;
    end
    if (rec.wait_c0 >= 0) begin
      longint lead_at = rec.wait_c0 + rec.cfg.budget - intake_lead;
      if (lead_at < rec.wait_from) lead_at = rec.wait_from;
      if (at < 0 || lead_at <= at) begin
        at = lead_at;
        by_timer = 1'b0;
      end
    end
    return at;
  endfunction

  // Close intakes on their two timers
  function void tick(longint cycle);
    abort_close(cycle);
    foreach (recs[i]) begin
      tb_slot_rec rec = recs[i];
      bit by_timer;
      longint at = close_at(rec, by_timer);
      if (!rec.intake_closed && at >= 0 && cycle >= at) begin
        close_rec(rec);
        rec.timed_close = at;
        rec.timer_close = by_timer;
      end
    end
  endfunction

  // A granule whose first beat comes in the cycle of a timed close or the cycle after, or earlier
  // while its last beat comes later, may have been taken or dropped. After one such granule at a
  // budget timer close, so may any later granule.
  function bit near_close(tb_slot_rec rec, longint cycle);
    if (rec.aborted || rec.timed_close < 0) return 1'b0;
    return cycle <= rec.timed_close + 1 || (rec.timer_close && rec.timer_unsure);
  endfunction

  // Take the side of an undecided granule from the first of its REs to leave
  function void resolve(tb_slot_rec rec, int p, bit accepted);
    rec.taken[p] = accepted;
    either_open--;
    if (accepted) begin
      ctr[CTR_GRAN_ACCEPTED]++;
      ctr[CTR_GRAN_MISSING]--;
      if (rec.result[p].flags[0]) ctr[CTR_GRAN_SINGULAR]++;
    end else begin
      ctr[CTR_GRAN_OLD]++;
    end
  endfunction

  // Range of a counter while undecided granules remain
  function void ctr_range(int i, output longint lo, output longint hi);
    lo = ctr[i];
    hi = ctr[i];
    case (i)
      CTR_GRAN_MISSING: lo -= either_open;
      CTR_GRAN_ACCEPTED, CTR_GRAN_OLD, CTR_GRAN_ORDER, CTR_GRAN_EPOCH, CTR_GRAN_SINGULAR:
      hi += either_open;
      default: ;
    endcase
  endfunction

  // Close an intake, counting its outstanding granules and covariance groups
  function void close_rec(tb_slot_rec rec);
    int groups;
    ctr[CTR_GRAN_MISSING] += rec.close_intake(groups);
    ctr[TB_CTR_COV_MISSING] += groups;
  endfunction

  function void mark_missing(tb_slot_rec rec, int p);
    rec.missing[p] = 1'b1;
    if (rec.list_cov[p]) ctr[TB_CTR_COV_MISSING]++;
    else ctr[CTR_GRAN_MISSING]++;
  endfunction

  // A covariance entry takes counter 22 where a granule takes 7, 8 or 10
  function int drop_ctr(tb_granule g, int index);
    return g.cov ? TB_CTR_COV_DROPPED : index;
  endfunction

  // tuser[25] makes a covariance entry only for an IRC allocation of the entry's slot
  function bit is_cov(tb_granule g);
    tb_slot_rec rec = lookup(g.slot_tag);
    return g.user_high[0] && rec != null && g.alloc < NALLOC && rec.cfg.irc[g.alloc];
  endfunction

  // A badly framed granule is judged at its first beat. One of the current slot closes the
  // previous intake, and the granules it skips are missing while its own position stays open.
  function void frame_skip(tb_granule g, tb_slot_rec rec, longint cycle);
    int pos;
    int skipped;
    if (rec != null && rec == current() && !rec.aborted) begin
      foreach (recs[i]) begin
        if (recs[i] != rec) begin
          close_rec(recs[i]);
          recs[i].timed_close = -1;
        end
      end
    end
    if (rec == null || rec.aborted || rec.intake_closed || g.epoch != rec.epoch ||
        !rec.valid_entry(g))
      return;
    pos = rec.entry_pos(g);
    skipped = pos - rec.last_pos - 1;
    if (skipped <= 0) return;
    for (int p = rec.last_pos + 1; p < pos; p++) begin
      mark_missing(rec, p);
    end
    rec.last_pos = pos - 1;
    $display("[%0d] badly framed granule %0d of slot %0d marks %0d granules missing", cycle, pos,
             rec.slot_num, skipped);
  endfunction

  // Run one accepted granule through the intake rules and the model
  function void granule(tb_granule g, int beats, longint cycle);
    tb_slot_rec rec = lookup(g.slot_tag);
    tb_slot_rec cur = current();
    int pos;
    bit undecided;
    bit in_progress = abort_cycle >= 0 && g.first_beat < abort_cycle && cycle >= abort_cycle;

    abort_close(cycle);
    if (beats != (g.cov ? cov_beats(nant) : est_beats(nant, nlayer))) begin
      frame_skip(g, rec, cycle);
      ctr[drop_ctr(g, CTR_GRAN_ORDER)]++;
      return;
    end

    // A granule whose first beat came before its tag's slot began was judged for an older slot of
    // the same number, which no longer holds a context, so it is dropped
    if (rec != null && rec.boundary >= g.first_beat) begin
      ctr[drop_ctr(g, CTR_GRAN_OLD)]++;
      return;
    end

    // A granule of an aborted slot whose last beat comes in the abort cycle or later is dropped.
    // One in progress in the abort cycle was judged at its first beat.
    if (rec != null && rec.aborted && cycle >= rec.abort_cycle) begin
      if (g.first_beat >= rec.abort_cycle) ctr[CTR_GRAN_ABORTED]++;
      else if (rec.closed_at_abort) ctr[drop_ctr(g, CTR_GRAN_OLD)]++;
      else if (g.epoch != rec.epoch) ctr[drop_ctr(g, CTR_GRAN_EPOCH)]++;
      else if (!rec.valid_entry(g) || rec.entry_pos(g) <= rec.last_pos)
        ctr[drop_ctr(g, CTR_GRAN_ORDER)]++;
      else ctr[CTR_GRAN_ABORTED]++;
      return;
    end
    // Judge the tag against the slot that was current at the first beat. Boundaries after it can
    // move the current number far enough on that the tag looks ahead again.
    if (rec == null) begin
      tb_slot_rec first_cur = current_at(g.first_beat);
      int ahead = (first_cur == null) ? 0 : (g.slot_tag - first_cur.slot_num + 256) % 256;
      state.check(!(ahead >= 1 && ahead <= 127), $sformatf(
                  "estimate for slot %0d accepted before its slot began", g.slot_tag));
      ctr[drop_ctr(g, CTR_GRAN_OLD)]++;
      return;
    end
    // The intake judges a granule at its first beat, which can come before the close when the
    // last beat comes after it
    if (rec.intake_closed && !near_close(rec, g.first_beat)) begin
      if (rec.timed_close >= 0 && cycle < rec.timed_close + 64) begin
        $display("[%0d] granule of slot %0d allocation %0d index %0d ended %0d cycles after the timed close of cycle %0d, dropped",
                 cycle, rec.slot_num, g.alloc, g.gidx, cycle - rec.timed_close, rec.timed_close);
      end
      ctr[drop_ctr(g, CTR_GRAN_OLD)]++;
      return;
    end
    undecided = rec.intake_closed;

    // A granule of the current slot closes the previous intake
    if (rec == cur) begin
      foreach (recs[i]) begin
        if (recs[i] != cur) begin
          close_rec(recs[i]);
          recs[i].timed_close = -1;
        end
      end
    end

    // A granule that would be dropped anyway counts on one counter or the other
    if (g.epoch != rec.epoch || !rec.valid_entry(g) || rec.entry_pos(g) <= rec.last_pos) begin
      if (undecided) either_open++;
      else if (g.epoch != rec.epoch) ctr[drop_ctr(g, CTR_GRAN_EPOCH)]++;
      else ctr[drop_ctr(g, CTR_GRAN_ORDER)]++;
      return;
    end
    pos = rec.entry_pos(g);
    if (in_progress) begin
      ctr[CTR_GRAN_ABORTED]++;
      return;
    end

    // Keep the weights of an undecided granule, and let its REs show the side. A covariance entry
    // has no REs of its own to show it, so the scoreboard stops there.
    if (undecided) begin
      state.check(!g.cov, $sformatf(
                  "covariance entry %0d of slot %0d ended on either side of the timed close of cycle %0d",
                  pos, rec.slot_num, rec.timed_close));
      rec.result[pos] = g.cov ? invert(rec, g) : compute(rec, g);
      rec.either[pos] = 1'b1;
      if (rec.timer_close) rec.timer_unsure = 1'b1;
      either_open++;
      either_total++;
      $display("[%0d] granule %0d of slot %0d ended %0d cycles after the timed close of cycle %0d, either side",
               cycle, pos, rec.slot_num, cycle - rec.timed_close, rec.timed_close);
      return;
    end

    for (int p = rec.last_pos + 1; p < pos; p++) begin
      mark_missing(rec, p);
    end
    rec.last_pos = pos;
    rec.last_beat = cycle;
    if (g.cov) begin
      rec.result[pos] = invert(rec, g);
      ctr[TB_CTR_COV_ACCEPTED]++;
      return;
    end
    rec.result[pos] = compute(rec, g);
    ctr[CTR_GRAN_ACCEPTED]++;
    if (rec.result[pos].flags[0]) ctr[CTR_GRAN_SINGULAR]++;
    if (pos == rec.nlist - 1) rec.intake_closed = 1'b1;
  endfunction

  // Invert the covariance of an accepted entry for the granules of its group
  function tb_weights invert(tb_slot_rec rec, tb_granule g);
    tb_weights res = new();
    int csh;
    res.cov_entry = 1'b1;
    dn_c_cov_invert(nant, rec.cfg.ant_mask[g.alloc], rec.cfg.noise_var[g.alloc], rec.cfg.det_floor,
                    g.raw, csh, res.q, res.qexp, res.singular);
    return res;
  endfunction

  function tb_weights compute(tb_slot_rec rec, tb_granule g);
    tb_weights res = new();
    int a24[128];
    int inv_blk[128];
    int inv_bexp[16];
    int sigma_m;
    int a = g.alloc;
    // IRC granule with the inverse of its group, or with none when the group is missing
    if (rec.cfg.irc[a]) begin
      tb_weights cov = rec.result[rec.cov_pos_of(a, rec.cfg.cov_of_gran(a, g.gidx))];
      int q[2048];
      int bm[512];
      int sb;
      int uexp;
      int qexp = 0;
      int singular = 0;
      foreach (q[i]) q[i] = 0;
      res.cov_missing = cov == null;
      if (cov != null) begin
        q = cov.q;
        qexp = cov.qexp;
        singular = cov.singular;
      end
      dn_c_granule_irc(nant, nlayer, rec.cfg.layers[a], rec.cfg.ant_mask[a], rec.cfg.det_floor,
                       g.h, q, qexp, singular, int'(res.cov_missing), res.hexp, bm, sb, uexp, a24,
                       res.aexp, sigma_m, inv_blk, inv_bexp, res.w, res.wexp, res.sinr, res.flags);
      return res;
    end
    dn_c_granule(nant, nlayer, rec.cfg.layers[a], rec.cfg.ant_mask[a], rec.cfg.noise_var[a],
                 rec.cfg.det_floor, g.h, res.hexp, a24, res.aexp, sigma_m, inv_blk, inv_bexp, res.w,
                 res.wexp, res.sinr, res.flags);
    if (accuracy_on) begin
      res.dflags = dn_d_granule(
          nant,
          nlayer,
          rec.cfg.layers[a],
          rec.cfg.ant_mask[a],
          rec.cfg.noise_var[a],
          g.h,
          res.dw,
          res.dbeta,
          res.dsinr
      );
    end
    return res;
  endfunction

  // Queue one accepted RE, or count it when no allocation covers it
  function void add_re(int slot_tag, int sym, int src_epoch, int sc, longint sym_start, tb_re re,
                       bit truncated = 1'b0, bit carried_last = 1'b0);
    tb_re_item  item = new();
    tb_slot_rec rec = lookup(slot_tag);
    tb_slot_rec cur = current();
    item.rec = rec;
    item.slot_tag = slot_tag;
    item.sym = sym;
    item.src_epoch = src_epoch;
    item.sc = sc;
    item.sym_start = sym_start;
    item.accepted = state.cycle();
    item.aborted = rec != null && rec.aborted;
    item.truncated = truncated;
    item.carried_last = carried_last;
    item.active_epoch = (cur != null) ? cur.epoch : 0;
    item.re = re;
    item.alloc = -1;
    item.pos = -1;
    res_accepted++;
    if (rec != null) begin
      item.alloc = rec.cfg.alloc_of_prb(sc / SC_PER_PRB);
      if (item.alloc < 0) begin
        ctr[CTR_RE_UNCOVERED]++;
        last_uncovered = item.accepted;
        return;
      end
      item.pos = rec.pos_of(
          item.alloc, (sc / SC_PER_PRB - rec.cfg.prb_start[item.alloc]) / rec.cfg.gran[item.alloc]);

      // The first RE that waits for weights makes its symbol the oldest waiting one
      if (!rec.aborted && !truncated && src_epoch == rec.epoch && rec.wait_c0 < 0) begin
        rec.wait_c0 = sym_start;
        rec.wait_from = item.accepted;
      end
    end
    expected.push_back(item);
    if (longint'(expected.size()) > peak_occupancy) peak_occupancy = expected.size();
  endfunction

  // Sample tready low: NRB_MAX x 12 REs wait in the buffer. When the newest REs all wait for weights,
  // they are those REs, less one when an RE is part way in. An uncovered RE is given a few cycles to
  // be consumed, in case it holds a place until then.
  function void smp_stall(longint cycle, int full, bit partial);
    int n = full - int'(partial);
    if (cycle <= last_uncovered + 8) return;

    // Count an RE that left in this cycle, because it held its place until the edge
    state.check(expected.size() + int'(last_out == cycle) >= n, $sformatf(
                "s_axis_smp_tready low with %0d REs in the block, the buffer holds %0d",
                expected.size() + int'(last_out == cycle), n));
    stalls_judged++;
    if (expected.size() < n) return;
    for (int k = expected.size() - n; k < expected.size(); k++) begin
      tb_re_item item = expected[k];
      if (item.rec == null || item.aborted || item.truncated || item.src_epoch != item.rec.epoch)
        return;
    end
    for (int k = expected.size() - n; k < expected.size(); k++) expected[k].buffered_at = cycle;
  endfunction

  // Compare one output beat with the head of the queue
  function void check_out(logic [255:0] data, logic [159:0] user, logic last, longint cycle);
    tb_re_item item;
    dn_out_user_t got;
    dn_out_user_t want;
    logic [255:0] want_data = '0;
    logic want_last;
    string where;
    int out[16];
    int reason;
    bit grace;

    state.check(expected.size() > 0, "output beat with no RE outstanding");
    item = expected.pop_front();
    outputs++;
    last_out = cycle;

    // Up to two REs, the first to leave after an abort, may leave unchanged. A beat in the cycle of
    // the abort write is already on the port and does not use one up.
    grace = grace_open && (grace_left > 0 || cycle == abort_cycle);
    if (abort_cycle >= 0 && cycle > abort_cycle && grace_left > 0) grace_left--;
    got   = dn_out_user_t'(user);
    where = $sformatf("RE slot %0d sym %0d sc %0d", item.slot_tag, item.sym, item.sc);

    // Unknown slot: zeroed, allocation and layers 0, the active epoch after its last beat, and
    // tlast only where the sample carried it
    if (item.rec == null) begin
      want = '0;
      want.flags[FLAG_UNKNOWN_SLOT] = 1'b1;
      want.slot = 8'(item.slot_tag);
      want.sym = 4'(item.sym);
      want.epoch = 4'(item.active_epoch);
      ctr[CTR_RE_OUT]++;
      ctr[CTR_RE_UNKNOWN]++;
      if (item.truncated) begin
        want.flags[TB_FLAG_TRUNCATED] = 1'b1;
        ctr[TB_CTR_RE_TRUNCATED]++;
        truncated_out++;
        check_truncated_flags(got, where);
      end
      state.check(data == '0, $sformatf("%s: unknown slot, data %h", where, data));
      state.check(user == 160'(want), $sformatf(
                  "%s: unknown slot, tuser\n  got  %h\n  want %h", where, user, 160'(want)));
      state.check(last == item.carried_last, $sformatf(
                  "%s: unknown slot, tlast %0d, sample tlast %0d", where, last, item.carried_last));
      return;
    end

    want = '0;
    want.layers = 4'(item.rec.cfg.layers[item.alloc]);
    want.slot = 8'(item.slot_tag);
    want.sym = 4'(item.sym);
    want.alloc = 4'(item.alloc);
    want.epoch = 4'(item.rec.epoch);
    want_last = item.carried_last || (item.sc == item.rec.cfg.last_sc(item.alloc));
    if (item.aborted && check_aborted(item, data, got, last, grace, where)) return;
    ctr[CTR_RE_OUT]++;

    // Zero a truncated RE with TRUNCATED, keeping EPOCH_MISMATCH and its tlast
    if (item.truncated) begin
      reason = -1;
      truncated_out++;
      check_truncated_flags(got, where);
      want.flags[TB_FLAG_TRUNCATED] = 1'b1;
      ctr[TB_CTR_RE_TRUNCATED]++;
      if (item.src_epoch != item.rec.epoch) begin
        want.flags[FLAG_EPOCH_MISMATCH] = 1'b1;
        ctr[CTR_RE_EPOCH]++;
      end
    end else begin
      reason = expected_reason(item, got, cycle, where);
    end

    case (reason)
      FLAG_EPOCH_MISMATCH: begin
        want.flags[FLAG_EPOCH_MISMATCH] = 1'b1;
        ctr[CTR_RE_EPOCH]++;
      end
      FLAG_LATE: begin
        longint delay = cycle - item.sym_start;
        want.flags[FLAG_LATE] = 1'b1;
        ctr[CTR_RE_LATE]++;

        // An RE that had left the buffer when its bank expired may leave late before its deadline
        state.check(delay >= item.rec.cfg.budget || expiry_either(item, cycle), $sformatf(
                    "%s: late RE left %0d cycles after its symbol began, budget %0d",
                    where,
                    delay,
                    item.rec.cfg.budget
                    ));
        if (late_delay_min < 0 || delay < late_delay_min) late_delay_min = delay;
        if (delay > late_delay_max) late_delay_max = delay;
      end
      FLAG_EST_MISSING: begin
        want.flags[FLAG_EST_MISSING] = 1'b1;
        ctr[CTR_RE_MISSING]++;
      end
      -1: ;
      default: begin
        tb_weights res = item.rec.result[item.pos];
        int layers = item.rec.cfg.layers[item.alloc];
        if (res.cov_missing) begin
          want.flags[TB_FLAG_COV_MISSING] = 1'b1;
          ctr[TB_CTR_RE_COV_MISSING]++;
          cov_missing_out++;
        end else begin
          dn_c_equalize(nant, layers, res.w, res.wexp, item.rec.cfg.out_shift, item.re.y, out);
          for (int l = 0; l < 8; l++) begin
            want_data[32*l+:16] = 16'(out[2*l]);
            want_data[32*l+16+:16] = 16'(out[2*l+1]);
            if (l < layers) want.sinr[l] = 16'(res.sinr[l]);
          end
          want.flags[FLAG_NEAR_SINGULAR] = res.flags[0];
          ctr[CTR_RE_EQUALIZED]++;
          item.rec.equalized++;
          if (accuracy_on && !item.rec.cfg.irc[item.alloc]) accumulate(item, res, layers, data, got);
        end
      end
    endcase

    if (data != want_data) check_other_epoch(item, data, where);
    state.check(user == 160'(want), $sformatf(
                "%s alloc %0d granule %0d: tuser\n  got  %h\n  want %h",
                where,
                item.alloc,
                item.pos,
                user,
                160'(want)
                ));
    state.check(data == want_data, $sformatf(
                "%s alloc %0d granule %0d: data\n  got  %h\n  want %h",
                where,
                item.alloc,
                item.pos,
                data,
                want_data
                ));
    state.check(last == want_last, $sformatf("%s: tlast %0d, expected %0d", where, last, want_last
                ));
    if (capture > 0) captured[capture].push_back({user[127:0], data});
  endfunction

  function void check_truncated_flags(dn_out_user_t got, string where);
    state.check(got.flags[TB_FLAG_TRUNCATED] && !got.flags[FLAG_EST_MISSING], $sformatf(
                "%s: truncated RE with flags 0x%02h, expected TRUNCATED without EST_MISSING",
                where,
                got.flags
                ));
  endfunction

  // Fail on an RE that carries the equalization of another epoch's weights
  function void check_other_epoch(tb_re_item item, logic [255:0] data, string where);
    int out[16];
    if (data == '0) return;
    foreach (recs[i]) begin
      tb_slot_rec rec = recs[i];
      logic [255:0] other = '0;
      int a;
      int p;
      if (rec.epoch == item.rec.epoch) continue;
      a = rec.cfg.alloc_of_prb(item.sc / SC_PER_PRB);
      if (a < 0) continue;
      p = rec.pos_of(a, (item.sc / SC_PER_PRB - rec.cfg.prb_start[a]) / rec.cfg.gran[a]);
      if (rec.result[p] == null) continue;
      dn_c_equalize(nant, rec.cfg.layers[a], rec.result[p].w, rec.result[p].wexp, rec.cfg.out_shift,
                    item.re.y, out);
      for (int l = 0; l < 8; l++) begin
        other[32*l+:16] = 16'(out[2*l]);
        other[32*l+16+:16] = 16'(out[2*l+1]);
      end
      if (other == data) begin
        other_epoch++;
        state.check(0, $sformatf(
                    "%s: equalized with the weights of slot %0d epoch %0d, its own epoch is %0d",
                    where,
                    rec.slot_num,
                    rec.epoch,
                    item.rec.epoch
                    ));
      end
    end
  endfunction

  // Check an RE of an aborted slot and return 1, or return 0 when it may keep its normal outcome
  function bit check_aborted(tb_re_item item, logic [255:0] data, dn_out_user_t got, logic last,
                             bit grace, string where);
    logic [FLAG_W-1:0] want = FLAG_W'(1 << FLAG_ABORTED);
    if (!got.flags[FLAG_ABORTED]) begin
      state.check(grace && item.accepted < abort_cycle, $sformatf(
                  "%s: left after the abort of cycle %0d without ABORTED", where, abort_cycle));
      return 1'b0;
    end
    grace_open = 1'b0;
    ctr[CTR_RE_OUT]++;
    ctr[CTR_RE_ABORTED]++;
    if (item.src_epoch != item.rec.epoch) begin
      want[FLAG_EPOCH_MISMATCH] = 1'b1;
      ctr[CTR_RE_EPOCH]++;
      aborted_mismatch++;
    end
    state.check(data == '0 && got.sinr == '0 && got.flags == want, $sformatf(
                "%s: aborted RE with flags 0x%02h data %0s sinr %0s",
                where,
                got.flags,
                data == '0 ? "zero" : "nonzero",
                got.sinr == '0 ? "zero" : "nonzero"
                ));
    state.check(got.layers == 4'(item.rec.cfg.layers[item.alloc]) && got.slot == 8'(item.slot_tag)
                && got.sym == 4'(item.sym) && got.alloc == 4'(item.alloc)
                && got.epoch == 4'(item.rec.epoch), $sformatf(
                "%s: aborted RE tuser names slot %0d sym %0d alloc %0d epoch %0d layers %0d",
                where,
                got.slot,
                got.sym,
                got.alloc,
                got.epoch,
                got.layers
                ));
    state.check(last == (item.carried_last || item.sc == item.rec.cfg.last_sc(item.alloc)),
                $sformatf("%s: aborted RE tlast %0d", where, last));
    return 1'b1;
  endfunction

  // An RE in the block when its bank expired, which may not have started in the equalizer by then
  function bit expiry_either(tb_re_item item, longint cycle);
    return item.rec.expired >= 0 && item.accepted < item.rec.expired &&
        cycle > item.rec.expired + 1 && item.buffered_at <= item.rec.expired;
  endfunction

  // Decide how an RE must leave: 0 equalized, else the flag that zeroes it
  function int expected_reason(tb_re_item item, dn_out_user_t got, longint cycle, string where);
    tb_slot_rec rec = item.rec;
    int p = item.pos;
    if (item.src_epoch != rec.epoch) return FLAG_EPOCH_MISMATCH;
    if (rec.late_sym[item.sym]) return FLAG_LATE;
    if (late_open && got.flags[FLAG_LATE] && cycle >= item.sym_start + rec.cfg.budget) begin
      return FLAG_LATE;
    end

    // An RE that arrives once its slot's bank has expired, or still waits in the buffer after the
    // expiry, waits for its deadline
    if (rec.expired >= 0 && (item.accepted >= rec.expired || item.buffered_at > rec.expired))
      return FLAG_LATE;

    // REs start in the equalizer in arrival order, so after the first RE of a slot that leaves late
    // by the expiry every later one does too
    if (expiry_either(item, cycle)) begin
      if (rec.expiry_late || got.flags[FLAG_LATE]) begin
        rec.expiry_late = 1'b1;
        expiry_late++;
        return FLAG_LATE;
      end
      expiry_normal++;
    end
    if (rec.either[p]) begin
      if (rec.taken[p] < 0) begin
        resolve(rec, p, !got.flags[FLAG_EST_MISSING]);
        $display("%s: granule %0d near the timed close was %0s", where, p,
                 rec.taken[p] == 1 ? "taken" : "dropped");
      end
      return rec.taken[p] == 1 ? 0 : FLAG_EST_MISSING;
    end
    if (rec.result[p] != null) return 0;
    if (rec.missing[p] || rec.unplanned[p] || rec.intake_closed) return FLAG_EST_MISSING;
    state.check(0, $sformatf("%s: RE left before its granule %0d was received", where, p));
    return 0;
  endfunction

  // Error and SINR statistics against the double-precision path
  function void accumulate(tb_re_item item, tb_weights res, int layers, logic [255:0] data,
                           dn_out_user_t got);
    real dout[16];
    real scale = 2.0 ** item.rec.cfg.out_shift;
    int a = item.alloc;
    dn_d_equalize(nant, layers, res.dw, item.re.y, dout);
    res_compared[a]++;
    for (int l = 0; l < layers; l++) begin
      real re_err = $itor($signed(data[32*l+:16])) / scale - dout[2*l];
      real im_err = $itor($signed(data[32*l+16+:16])) / scale - dout[2*l+1];
      err_power[a] += re_err * re_err + im_err * im_err;
      ref_power[a] += dout[2*l] * dout[2*l] + dout[2*l+1] * dout[2*l+1];
      if (sinr_has_target(res.dsinr[l])) begin
        real got_db = 10.0 * $log10(sinr_value(got.sinr[l]));
        real want_db = 10.0 * $log10(res.dsinr[l]);
        real diff = (got_db > want_db) ? got_db - want_db : want_db - got_db;
        if (diff > sinr_err_max_db[a]) sinr_err_max_db[a] = diff;
        sinr_compared[a]++;
      end
    end
  endfunction

  // SINR up to 30 dB has an accuracy target
  static function bit sinr_has_target(real sinr);
    return sinr > 0.0 && sinr <= 1000.0;
  endfunction

  // Take the mantissa into an int first, because Verilator 5.052 widens code[10:0] to the whole
  // code when the part-select is summed inside $itor.
  static function real sinr_value(logic [15:0] code);
    int e = int'(code[15:11]);
    int m = int'(code[10:0]);
    if (e == 0) return 1.0e-30;
    return $itor(2048 + m) * (2.0 ** (e - 27));
  endfunction
endclass
