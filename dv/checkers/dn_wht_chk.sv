// Whitening unit checker

module dn_wht_chk
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int WHT_MACS = 256,
    parameter int HS_SLOT_W = 7,
    parameter int BEAT_IDX_W = 4,
    parameter int CLOSE_W = 2,
    parameter int DUE_W = 18,
    localparam int RSLOT_W = $clog2(QRING_DEPTH),
    localparam int LIDX_W = (NLAYER > 1) ? $clog2(NLAYER) : 1,
    localparam int ORDER_W = CLOSE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Ring
    input logic commit,
    input logic [RSLOT_W-1:0] commit_slot,
    input logic [SLOT_W-1:0] commit_tag,
    input logic [GIDX_W-1:0] commit_pos,
    input logic release_head,
    input logic [RSLOT_W:0] ring_count,
    input logic [RSLOT_W-1:0] head_idx,
    input logic stage_use,
    input logic [RSLOT_W-1:0] stage_idx,
    input logic issue_use,
    input logic [RSLOT_W-1:0] issue_idx,

    // Granules in and out
    input logic hin_valid,
    input dn_gran_hdr_t hin_hdr,
    input logic hin_take,
    input logic [LIDX_W-1:0] hin_col_a_idx,
    input logic [LIDX_W-1:0] hin_col_b_idx,
    input logic [NANT-1:0][CPLX_W-1:0] hin_col_a,
    input logic [NANT-1:0][CPLX_W-1:0] hin_col_b,
    input logic gram_valid,
    input dn_gran_hdr_t gram_hdr,
    input logic gram_take,
    input logic [LIDX_W-1:0] gram_col_a_idx,
    input logic [LIDX_W-1:0] gram_col_b_idx,
    input logic [NANT-1:0][CPLX_W-1:0] gram_col_a,
    input logic [NANT-1:0][CPLX_W-1:0] gram_col_b,
    input logic through,
    input logic through_q,
    input logic fetch_start,
    input logic mac_start,
    input logic fetch_last,

    // H store writes
    input logic b_wr_en,
    input logic b_wr_ready,
    input logic [HS_SLOT_W-1:0] b_wr_slot,
    input logic [BEAT_IDX_W-1:0] b_wr_beat,
    input logic [AXIS_IN_W-1:0] b_wr_data,

    // Ring entries by order, and the head granule's match
    input logic [ORDER_W-1:0] entry_order[QRING_DEPTH],
    input dn_qring_hdr_t ring_hdr[QRING_DEPTH],
    input logic match_found,
    input logic commit_open,
    input logic commit_dead,
    input logic [ORDER_W-1:0] commit_order,

    // Closes
    input logic close_valid,
    input logic [SLOT_W-1:0] close_slot,
    input logic [GIDX_W:0] close_count,
    input logic [GIDX_W:0] close_cov,
    input logic close_push,
    input logic close_pop,
    input logic [CLOSE_W:0] close_used,
    input logic [2**CLOSE_W-1:0][GIDX_W:0] close_due,
    input logic [2**CLOSE_W-1:0][DUE_W-1:0] close_fold,
    input logic [DUE_W-1:0] dead_due,
    input logic take_open,
    input logic [GIDX_W:0] open_taken,
    input logic [GIDX_W:0] open_committed
);

  localparam int CLOSE_DEPTH = 2 ** CLOSE_W;

  // Ring occupancy and order
  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ring_count
      < (RSLOT_W + 1)'(QRING_DEPTH));

  a_commit_tail :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_slot
      == RSLOT_W'(head_idx + ring_count));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= (RSLOT_W + 1)'(QRING_DEPTH));

  // Follow every intake close whose commits are still due or that the unit still queues.
  // Commits reach the ring in intake order and those of one intake carry list positions 0 to
  // cov - 1, so each commit is owned by the oldest listed close with commits left, or by the
  // open intake, and no slot number is compared across intakes.
  localparam int LIST_DEPTH = 32;

  logic [LIST_DEPTH-1:0][SLOT_W-1:0] list_slot;
  int list_cov[LIST_DEPTH];
  int list_made[LIST_DEPTH];
  logic [LIST_DEPTH-1:0] list_queued;
  int list_used;
  int open_made;
  logic [SLOT_W-1:0] open_slot;

  logic [LIST_DEPTH-1:0][SLOT_W-1:0] list_slot_next;
  int list_cov_next[LIST_DEPTH];
  int list_made_next[LIST_DEPTH];
  logic [LIST_DEPTH-1:0] list_queued_next;
  int list_used_next;
  int open_made_next;
  logic [SLOT_W-1:0] open_slot_next;

  int owner;
  int owner_order;
  logic owner_open;
  logic owner_queued;
  logic [SLOT_W-1:0] owner_slot;
  int owner_pos;
  logic commit_next_intake;
  logic pop_unmatched;
  logic list_full;

  // Find the owner of a commit in this cycle
  always_comb begin
    owner = list_used;
    owner_order = 0;
    for (int i = LIST_DEPTH - 1; i >= 0; i--) begin
      if ((i < list_used) && (list_made[i] < list_cov[i])) begin
        owner = i;
      end
    end
    for (int i = 0; i < LIST_DEPTH; i++) begin
      if ((i < owner) && list_queued[i]) begin
        owner_order++;
      end
    end
    owner_open = (owner == list_used);
    owner_queued = !owner_open && list_queued[owner];
    owner_slot = owner_open ? open_slot : list_slot[owner];
    owner_pos = owner_open ? open_made : list_made[owner];
  end

  // A commit in the cycle of a close whose commits are all made starts the next intake
  assign commit_next_intake = commit && owner_open && close_valid
      && (open_made >= int'(close_cov));

  always_comb begin
    int kept;
    int first;
    list_slot_next = list_slot;
    list_cov_next = list_cov;
    list_made_next = list_made;
    list_queued_next = list_queued;
    list_used_next = list_used;
    open_made_next = open_made;
    open_slot_next = open_slot;
    pop_unmatched = 1'b0;
    list_full = 1'b0;

    // Count the commit
    if (commit && !owner_open) begin
      list_made_next[owner] = list_made[owner] + 1;
    end else if (commit && !commit_next_intake) begin
      open_made_next = open_made + 1;
      open_slot_next = commit_tag;
    end

    // Drain the oldest queued close
    if (close_pop) begin
      pop_unmatched = 1'b1;
      for (int i = 0; i < LIST_DEPTH; i++) begin
        if (pop_unmatched && (i < list_used) && list_queued[i]) begin
          list_queued_next[i] = 1'b0;
          pop_unmatched = 1'b0;
        end
      end
    end

    // List the arriving close while it is queued or has commits left, and open the next intake
    if (close_valid) begin
      if (close_push || (open_made_next < int'(close_cov))) begin
        if (list_used_next < LIST_DEPTH) begin
          list_slot_next[list_used_next] = close_slot;
          list_cov_next[list_used_next] = int'(close_cov);
          list_made_next[list_used_next] = open_made_next;
          list_queued_next[list_used_next] = close_push;
          list_used_next++;
        end else begin
          list_full = 1'b1;
        end
      end
      open_made_next = commit_next_intake ? 1 : 0;
      if (commit_next_intake) begin
        open_slot_next = commit_tag;
      end
    end

    // Drop the closes at the front that are drained with every commit made
    kept = list_used_next;
    first = 0;
    for (int i = 0; i < LIST_DEPTH; i++) begin
      if ((first == i) && (i < kept) && !list_queued_next[i]
          && (list_made_next[i] >= list_cov_next[i])) begin
        first = i + 1;
      end
    end
    for (int i = 0; i < LIST_DEPTH; i++) begin
      if (i + first < LIST_DEPTH) begin
        list_slot_next[i] = list_slot_next[i+first];
        list_cov_next[i] = list_cov_next[i+first];
        list_made_next[i] = list_made_next[i+first];
        list_queued_next[i] = list_queued_next[i+first];
      end
    end
    list_used_next = kept - first;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_slot <= '0;
      list_queued <= '0;
      list_used <= 0;
      open_made <= 0;
      open_slot <= '0;
      for (int i = 0; i < LIST_DEPTH; i++) begin
        list_cov[i]  <= 0;
        list_made[i] <= 0;
      end
    end else begin
      list_slot <= list_slot_next;
      list_cov <= list_cov_next;
      list_made <= list_made_next;
      list_queued <= list_queued_next;
      list_used <= list_used_next;
      open_made <= open_made_next;
      open_slot <= open_slot_next;
    end
  end

  // Commits of one intake in list order from group 0, with its slot number
  a_commit_list_order :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_next_intake
      ? (commit_pos == '0)
      : (int'(commit_pos) == owner_pos
      && (commit_tag == owner_slot || (owner_open && open_made == 0))))
  else
    $error(
        "dn_wht_chk: commit of slot %0d group %0d, expected slot %0d group %0d",
        commit_tag,
        commit_pos,
        owner_slot,
        owner_pos
    );

  // Each commit given to the close that owns it
  a_commit_owner :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> owner_open
      ? (commit_open && !commit_dead)
      : (owner_queued ? (!commit_open && !commit_dead && int'(commit_order) == owner_order)
      : (!commit_open && commit_dead)))
  else
    $error(
        "dn_wht_chk: commit of slot %0d as %0d/%0b/%0b, owner %0d/%0b/%0b (order/open/dead)",
        commit_tag,
        commit_order,
        commit_open,
        commit_dead,
        owner_order,
        owner_open,
        !owner_open && !owner_queued
    );

  // A close names the slot of the commits made while its intake was open, and counts them
  int closing_made;
  logic [SLOT_W-1:0] closing_slot;

  assign closing_made = open_made + int'(commit && owner_open && !commit_next_intake);
  assign closing_slot = (open_made > 0) ? open_slot : commit_tag;

  a_close_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid && (closing_made > 0) |->
      close_slot == closing_slot && closing_made <= int'(close_cov))
  else
    $error(
        "dn_wht_chk: close of slot %0d counts %0d commits, %0d made for slot %0d",
        close_slot,
        close_cov,
        closing_made,
        closing_slot
    );

  // Count the commits checked against each kind of owner
  int commits_open = 0;
  int commits_queued = 0;
  int commits_dead = 0;

  always_ff @(posedge clk) begin
    if (rst_n && commit) begin
      commits_open <= commits_open + int'(owner_open);
      commits_queued <= commits_queued + int'(owner_queued);
      commits_dead <= commits_dead + int'(!owner_open && !owner_queued);
    end
  end

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_unmatched)
  else $error("dn_wht_chk: close drained with none queued");

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) !list_full)
  else $error("dn_wht_chk: more than %0d closes with commits due", LIST_DEPTH);

  // Release only committed entries that no granule in the array still reads
  a_release_committed :
  assert property (@(posedge clk) disable iff (!rst_n) release_head |-> ring_count != '0);

  a_release_unused :
  assert property (@(posedge clk) disable iff (!rst_n) release_head |-> !(stage_use
      && stage_idx == head_idx) && !(issue_use && issue_idx == head_idx));

  // Takes
  a_hin_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hin_take |-> hin_valid);

  a_gram_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gram_take |-> gram_valid);

  a_irc_take_finished :
  assert property (@(posedge clk) disable iff (!rst_n) hin_take && hin_hdr.irc |-> fetch_last);

  a_gram_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gram_valid && !gram_take |=> gram_valid
      && $stable(
      gram_hdr
  ));

  // MMSE pass-through equivalence
  a_through_valid :
  assert property (@(posedge clk) disable iff (!rst_n) through && !hin_hdr.irc |-> gram_valid
      == hin_valid && gram_hdr == hin_hdr && hin_take == gram_take);

  a_through_reads :
  assert property (@(posedge clk) disable iff (!rst_n) through && !hin_hdr.irc |-> hin_col_a_idx
      == gram_col_a_idx && hin_col_b_idx == gram_col_b_idx);

  a_through_data :
  assert property (@(posedge clk) disable iff (!rst_n) through_q |-> gram_col_a == hin_col_a
      && gram_col_b == hin_col_b);

  a_irc_held :
  assert property (@(posedge clk) disable iff (!rst_n) through && hin_hdr.irc |-> !gram_valid);

  // H store write handshake
  a_hstore_hold :
  assert property (@(posedge clk) disable iff (!rst_n) b_wr_en && !b_wr_ready |=> b_wr_en
      && $stable(
      b_wr_slot
  ) && $stable(
      b_wr_beat
  ) && $stable(
      b_wr_data
  ));

  // Close queue room
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_push |-> close_used
      < (CLOSE_W + 1)'(CLOSE_DEPTH) || close_pop)
  else $fatal(1, "dn_wht: close queue overflow");

  // A waiting close has an accepted granule not yet taken, and dn_hin's granule store holds
  // at most two of those
  a_close_bound :
  assert property (@(posedge clk) disable iff (!rst_n) close_used <= (CLOSE_W + 1)'(2))
  else $error("dn_wht: %0d closes wait, more than the granule store holds", close_used);

  // Granules and commits of the open intake within its close's counts
  localparam int COUNT_MAX = 2 ** (GIDX_W + 1) - 1;

  a_close_taken :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> int'(close_count)
      >= int'(open_taken) + int'(take_open))
  else $error("dn_wht: close counts %0d granules, %0d taken", close_count, open_taken + take_open);

  a_close_committed :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> int'(close_cov)
      >= int'(open_committed) + int'(commit_open))
  else $error("dn_wht: close counts %0d commits, %0d made", close_cov, open_committed + commit_open);

  a_open_taken_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_open |-> int'(open_taken)
      < COUNT_MAX);

  a_open_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_open |-> int'(open_committed)
      < COUNT_MAX);

  // Keep every count of commits still due below the width it is held in. Each counter holds
  // part of the total, and a cycle adds at most one close's commits to it.
  longint due_total;

  always_comb begin
    due_total = longint'(dead_due);
    for (int k = 0; k < CLOSE_DEPTH; k++) begin
      if (k < int'(close_used)) begin
        due_total += longint'(close_due[k]) + longint'(close_fold[k]);
      end
    end
  end

  a_due_room :
  assert property (@(posedge clk) disable iff (!rst_n) due_total + longint'(close_cov)
      < (longint'(1) << DUE_W));

  // Check the slot number of each commit given to a queued close. The unit itself compares
  // none, so this catches a cov field that does not match the inverter's commits.
  logic [CLOSE_DEPTH-1:0][SLOT_W-1:0] queued_slot;
  logic [CLOSE_DEPTH-1:0][SLOT_W-1:0] queued_next;
  logic [CLOSE_W-1:0] queued_kept;

  always_comb begin
    queued_next = queued_slot;
    queued_kept = CLOSE_W'(close_used - (CLOSE_W + 1)'(close_pop));
    if (close_pop) begin
      for (int k = 0; k < CLOSE_DEPTH - 1; k++) begin
        queued_next[k] = queued_slot[k+1];
      end
    end
    if (close_push) begin
      queued_next[queued_kept] = close_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_slot <= '0;
    end else begin
      queued_slot <= queued_next;
    end
  end

  a_commit_close :
  assert property (@(posedge clk) disable iff (!rst_n) commit && !commit_dead && !commit_open
      && (commit_order < ORDER_W'(close_used)) |-> commit_tag == queued_slot[CLOSE_W'(commit_order)])
  else $error("dn_wht: commit of slot %0d given to a queued close of another slot", commit_tag);

  // An IRC granule at the head that finds no entry of order 0 while a later entry is in the
  // ring will never find one, because its own entry was committed ahead of that one
  logic later_entry;

  always_comb begin
    later_entry = 1'b0;
    for (int i = 0; i < QRING_DEPTH; i++) begin
      logic [RSLOT_W-1:0] idx;
      idx = head_idx + RSLOT_W'(i);
      if ((i < int'(ring_count)) && (entry_order[idx] != '1) && ((entry_order[idx] != '0)
          || (ring_hdr[idx].cov_pos > hin_hdr.cov_pos))) begin
        later_entry = 1'b1;
      end
    end
  end

  a_granule_entry :
  assert property (@(posedge clk) disable iff (!rst_n) hin_valid && hin_hdr.irc && !match_found
      |-> !later_entry)
  else $error("dn_wht: IRC granule of group %0d finds no entry", hin_hdr.cov_pos);

  // Entries of closes that have not drained keep the order of their closes in the ring
  logic order_sorted;

  always_comb begin
    order_sorted = 1'b1;
    for (int i = 0; i + 1 < QRING_DEPTH; i++) begin
      logic [RSLOT_W-1:0] idx;
      logic [RSLOT_W-1:0] next_idx;
      idx = head_idx + RSLOT_W'(i);
      next_idx = head_idx + RSLOT_W'(i + 1);
      if ((i + 1 < int'(ring_count)) && (entry_order[idx] != '1) && (entry_order[next_idx] != '1)
          && (entry_order[idx] > entry_order[next_idx])) begin
        order_sorted = 1'b0;
      end
    end
  end

  a_order_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) order_sorted);

  // Time an IRC granule that starts in an empty unit up to its offer to the Gram unit
  localparam int LATENCY = wht_latency(NANT, NLAYER, WHT_MACS);

  int cycle;
  int start_cycle;
  bit timing;
  int latencies_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing <= 1'b0;
      latencies_timed <= 0;
    end else if (!timing) begin
      if (fetch_start && through) begin
        timing <= 1'b1;
        start_cycle <= cycle;
      end
    end else if (gram_valid) begin
      timing <= 1'b0;
      latencies_timed <= latencies_timed + 1;
      a_latency :
      assert (cycle - start_cycle == LATENCY)
      else
        $error(
            "dn_wht: IRC granule offered %0d cycles after its start, wht_latency is %0d",
            cycle - start_cycle,
            LATENCY
        );
    end
  end

  // Space the MAC passes at least wht_interval apart
  localparam int INTERVAL = wht_interval(NANT, NLAYER, WHT_MACS);

  bit start_seen;
  int last_start;
  int intervals_met;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
      intervals_met <= 0;
    end else if (mac_start) begin
      start_seen <= 1'b1;
      last_start <= cycle;
      if (start_seen) begin
        a_interval :
        assert (cycle - last_start >= INTERVAL)
        else
          $error(
              "dn_wht: MAC passes started %0d cycles apart, wht_interval is %0d",
              cycle - last_start,
              INTERVAL
          );
        if (cycle - last_start == INTERVAL) begin
          intervals_met <= intervals_met + 1;
        end
      end
    end
  end

  // Count the kinds of close seen over every reset
  int closes_queued = 0;
  int closes_folded = 0;
  int closes_taken_folded = 0;
  int closes_folded_behind = 0;

  always_ff @(posedge clk) begin
    if (rst_n && close_valid) begin
      closes_queued <= closes_queued + int'(close_push);
      closes_folded <= closes_folded + int'(!close_push);
      closes_taken_folded <= closes_taken_folded + int'(!close_push && close_count != '0);
      closes_folded_behind <= closes_folded_behind + int'(!close_push
          && (close_used > (CLOSE_W + 1)'(close_pop)));
    end
  end

  final begin
    $display(
        "dn_wht_chk: %0d IRC granules timed against wht_latency, %0d MAC passes at wht_interval",
        latencies_timed,
        intervals_met
    );
    $display(
        "dn_wht_chk: %0d closes queued, %0d folded (%0d with granules, %0d behind a queued close)",
        closes_queued,
        closes_folded,
        closes_taken_folded,
        closes_folded_behind
    );
    $display(
        "dn_wht_chk: %0d commits of the open intake checked, %0d of queued closes, %0d dead",
        commits_open,
        commits_queued,
        commits_dead
    );
  end

endmodule
