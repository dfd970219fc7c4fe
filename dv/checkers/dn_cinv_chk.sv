// Covariance inverter shell checker

module dn_cinv_chk
  import dn_pkg::*;
#(
    parameter  int DEPTH      = 80,
    localparam int SLOT_IDX_W = $clog2(DEPTH),
    localparam int RSLOT_W    = $clog2(QRING_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic cov_push,
    input logic [SLOT_IDX_W-1:0] cov_push_slot,
    // The checker reads the list fields of the push header only
    /* verilator lint_off UNUSEDSIGNAL */
    input dn_cov_hdr_t cov_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cov_rel,

    input logic ring_wr_en,
    input logic [RSLOT_W-1:0] ring_wr_slot,
    input logic ring_commit,
    input dn_qring_hdr_t ring_hdr,
    input logic ring_rel,

    input logic [SLOT_IDX_W:0] avail,
    input logic [RSLOT_W:0] ring_used
);

  // Pushed groups in list order, matched against the commits
  /* verilator lint_off BLKSEQ */

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [GIDX_W-1:0] cov_pos;
    logic missing;
  } group_t;

  group_t groups[$];
  int store_used;
  int store_next;
  int ring_next_commit;
  int ring_next_free;
  int ring_committed;
  int pushed_groups = 0;
  int committed_groups = 0;
  bit [QRING_DEPTH-1:0] ring_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups.delete();
      store_used = 0;
      store_next = 0;
      ring_next_commit = 0;
      ring_next_free = 0;
      ring_committed = 0;
      ring_full = '0;
    end else begin
      // Store slots are pushed in ring order into free slots
      if (cov_push) begin
        assert (int'(cov_push_slot) == store_next && store_used < DEPTH)
        else
          $error(
              "dn_cinv_chk: push into store slot %0d, expected %0d with %0d of %0d held",
              cov_push_slot,
              store_next,
              store_used,
              DEPTH
          );
        store_next = (store_next + 1) % DEPTH;
        store_used++;
        for (int g = 0; g < int'(cov_hdr.run); g++) begin
          groups.push_back('{slot: cov_hdr.slot, epoch: cov_hdr.epoch,
                           cov_pos: cov_hdr.cov_pos + GIDX_W'(g), missing: cov_hdr.missing});
          pushed_groups++;
        end
      end
      if (cov_rel) begin
        assert (store_used > 0)
        else $error("dn_cinv_chk: store slot freed with none held");
        store_used--;
      end

      // Columns go only to a ring slot that is not committed
      if (ring_wr_en) begin
        assert (!ring_full[ring_wr_slot])
        else $error("dn_cinv_chk: column written into committed ring slot %0d", ring_wr_slot);
      end

      // Commits follow the list, one ring slot after the other
      if (ring_commit) begin
        group_t want;
        committed_groups++;
        assert (int'(ring_wr_slot) == ring_next_commit && !ring_full[ring_wr_slot])
        else
          $error(
              "dn_cinv_chk: commit into ring slot %0d, expected free slot %0d",
              ring_wr_slot,
              ring_next_commit
          );
        if (groups.size() == 0) begin
          assert (0)
          else
            $error(
                "dn_cinv_chk: commit of group %0d of slot %0d with none pushed",
                ring_hdr.cov_pos,
                ring_hdr.slot
            );
        end else begin
          want = groups.pop_front();
          assert (ring_hdr.slot == want.slot && ring_hdr.epoch == want.epoch
              && ring_hdr.cov_pos == want.cov_pos && ring_hdr.missing == want.missing)
          else
            $error(
                "dn_cinv_chk: commit of slot %0d group %0d missing %0d, expected %0d %0d %0d",
                ring_hdr.slot,
                ring_hdr.cov_pos,
                ring_hdr.missing,
                want.slot,
                want.cov_pos,
                want.missing
            );
          assert (!want.missing || (!ring_hdr.singular && ring_hdr.qexp == '0))
          else $error("dn_cinv_chk: missing group committed with a result");
        end
        ring_full[ring_wr_slot] = 1'b1;
        ring_next_commit = (ring_next_commit + 1) % QRING_DEPTH;
        ring_committed++;
      end

      // Releases free committed slots in order
      if (ring_rel) begin
        assert (ring_committed > 0)
        else $error("dn_cinv_chk: inverse ring released with no committed slot");
        if (ring_committed > 0) begin
          ring_full[ring_next_free] = 1'b0;
          ring_next_free = (ring_next_free + 1) % QRING_DEPTH;
          ring_committed--;
        end
      end
    end
  end


  /* verilator lint_on BLKSEQ */

  // Occupancy bounds
  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) avail <= (SLOT_IDX_W + 1)'(DEPTH));

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= (RSLOT_W + 1)'(QRING_DEPTH));

  a_commit_pulse_data :
  assert property (@(posedge clk) disable iff (!rst_n) ring_commit |-> !ring_wr_en);

  final
    $display(
        "dn_cinv_chk: %0d groups pushed, %0d committed, %0d still listed",
        pushed_groups,
        committed_groups,
        groups.size()
    );

endmodule
