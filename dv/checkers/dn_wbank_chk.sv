// Weight bank ownership checker

module dn_wbank_chk
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input dn_bank_state_e [1:0] state,
    input logic [1:0][SLOT_W-1:0] slot,
    input logic [1:0] expired,
    input logic [SLOT_W-1:0] cur_slot,
    input logic cur_valid,
    input logic boundary,
    input logic prod_acq_req,
    input logic prod_acq_gnt,
    input logic prod_acq_bank,
    input logic prod_rel,
    input logic prod_lost,
    input logic prod_wr_en,
    input logic prod_meta_en,
    input logic cons_acq_req,
    input logic cons_acq_bank,
    input logic cons_acq_gnt,
    input logic cons_rel,
    input logic cons_rel_bank,
    input logic cons_rd_en,
    input logic cons_rd_bank,
    input logic abort_start,
    input logic [1:0] expire_free
);

  logic [1:0] writing;
  logic [1:0] holding;
  logic [1:0][SLOT_W-1:0] age;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      writing[b] = state[b] == BANK_WRITE;
      holding[b] = (state[b] == BANK_WRITE) || (state[b] == BANK_READY);
      age[b] = cur_slot - slot[b];
    end
  end

  // Producer owns at most one bank
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(&writing));

  a_prod_acq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prod_acq_req |-> !(|writing));

  a_prod_gnt_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      prod_acq_gnt |-> state[prod_acq_bank] == BANK_FREE);

  a_prod_gnt_write :
  assert property (@(posedge clk) disable iff (!rst_n) prod_acq_gnt |=> state[$past(
      prod_acq_bank
  )] == BANK_WRITE);

  a_prod_gnt_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(prod_acq_gnt && prod_lost));

  // Writes only into a bank held by the producer
  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (prod_wr_en || prod_meta_en) |-> (|writing));

  a_rel_owner :
  assert property (@(posedge clk) disable iff (!rst_n) prod_rel |-> (|writing));

  // Reads only from a bank held by the consumer, or granted to it in the same cycle
  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) cons_rd_en |-> state[cons_rd_bank] == BANK_READ
      || (cons_acq_gnt && (cons_acq_bank == cons_rd_bank)));

  // Releases only from a bank held by the consumer

  a_cons_rel_owner :
  assert property (@(posedge clk) disable iff (!rst_n) cons_rel |-> state[cons_rel_bank] == BANK_READ);

  // Consumer grant only of a ready, unexpired bank
  a_cons_gnt_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cons_acq_gnt |-> cons_acq_req && state[cons_acq_bank] == BANK_READY && !expired[cons_acq_bank]);

  // Mark the banks that hold weights when an abort starts, until they are free again
  logic [1:0] stale_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n || state[b] == BANK_FREE) begin
        stale_q[b] <= 1'b0;
      end
      if (rst_n && abort_start && state[b] != BANK_FREE) begin
        stale_q[b] <= 1'b1;
      end
    end
  end

  a_cons_gnt_read :
  assert property (@(posedge clk) disable iff (!rst_n) cons_acq_gnt |=> state[$past(
      cons_acq_bank
  )] == BANK_READ);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    // Bank of slot s is free after boundary s+2 unless the consumer holds it
    a_expire :
    assert property (@(posedge clk) disable iff (!rst_n)
        boundary && (age[b] > 8'd1) && holding[b] |=> state[b] == BANK_FREE);

    a_expire_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
        boundary && (age[b] > 8'd1) && (state[b] == BANK_READ) && !(cons_rel && cons_rel_bank == 1'(b))
        |=> expired[b]);

    a_no_gnt_expiring :
    assert property (@(posedge clk) disable iff (!rst_n)
        boundary && (age[b] > 8'd1) && cons_acq_req && cons_acq_bank == 1'(b) |-> !cons_acq_gnt);

    a_expired_read :
    assert property (@(posedge clk) disable iff (!rst_n) expired[b] |-> state[b] == BANK_READ);

    // An abort frees every bank the equalizer is not reading and expires the one it reads
    a_abort_free :
    assert property (@(posedge clk) disable iff (!rst_n) abort_start |=> !holding[b])
    else $fatal(1, "dn_wbank: bank still held after an abort");

    a_abort_expire :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_start && (state[b] == BANK_READ) && !(cons_rel && cons_rel_bank == 1'(b))
        |=> expired[b])
    else $fatal(1, "dn_wbank: bank in use not expired by an abort");

    // Weights written before an abort never reach an RE that starts after it
    a_stale_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        stale_q[b] |-> !(cons_acq_gnt && cons_acq_bank == 1'(b)))
    else $fatal(1, "dn_wbank: bank from before an abort granted");

    a_stale_unusable :
    assert property (@(posedge clk) disable iff (!rst_n)
        stale_q[b] |-> !(((state[b] == BANK_READY) || (state[b] == BANK_READ)) && !expired[b]))
    else $fatal(1, "dn_wbank: bank from before an abort usable");

    // A held tag is never older than the previous slot between boundaries
    a_fresh_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_valid && !boundary && holding[b] |-> age[b] <= 8'd1);

    // A released bank reads READY in the next cycle, the last of WBANK_READY_CYCLES
    a_ready_after_rel :
    assert property (@(posedge clk) disable iff (!rst_n)
        prod_rel && writing[b] && !abort_start && !expire_free[b] |=> state[b] == BANK_READY)
    else $error("dn_wbank_chk: bank %0d not READY the cycle after its release", b);
  end

endmodule
