// Gram unit checker

module dn_gram_chk
  import dn_pkg::*;
#(
    parameter int GRAM_MACS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic gs_valid,
    input logic gs_take,
    input logic [1:0] gs_psize,
    input logic fill_start,
    input logic drain_start,
    input logic drain_busy,
    input logic [2:0] drain_top,

    input logic wr_en,
    input logic [5:0] wr_slot,
    input logic [5:0] wr_entry,
    input logic [2*MANT_W-1:0] wr_data,
    input logic wr_irc,
    input logic signed [AEXP_W-1:0] wr_aexp,
    input logic [MANT_W-1:0] wr_sigma_m,
    input logic commit,
    input logic rel,
    input logic [6:0] ring_used,
    input logic [3:0] used_count,
    input logic [3:0] full_count,
    input logic entry_overflow
);

  localparam logic [MANT_W-1:0] MOST_NEGATIVE = {1'b1, {(MANT_W - 1) {1'b0}}};

  logic [MANT_W-1:0] re;
  logic [MANT_W-1:0] im;
  logic diag;
  logic [6:0] committed;

  assign re   = wr_data[MANT_W-1:0];
  assign im   = wr_data[2*MANT_W-1:MANT_W];
  assign diag = (wr_entry[5:3] == wr_entry[2:0]);

  // Slots committed and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
    end else begin
      committed <= committed + 7'(commit) - 7'(rel);
    end
  end

  // Granule store handshake
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gs_take |-> gs_valid);

  // Upper triangle only, Hermitian diagonal
  a_upper :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_entry[5:3] <= wr_entry[2:0]);

  a_diag_real :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && diag |-> im == '0 && !re[MANT_W-1]);

  a_symmetric_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> re != MOST_NEGATIVE && im != MOST_NEGATIVE);

  // The shift is never negative for MMSE, and at least -22 for IRC, where the identity alone
  // can set it. The IRC identity is a power of two, or saturated.
  a_aexp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> wr_aexp <= AEXP_W'(41) && (wr_irc ? wr_aexp >= -AEXP_W'(22) : wr_aexp >= 0));

  a_one_power :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && wr_irc |-> $onehot0(
      wr_sigma_m
  ) || wr_sigma_m == MANT_W'(2 ** (MANT_W - 1) - 1));

  c_left_shift :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && wr_irc && wr_aexp < 0);

  // Commit goes with the last entry of the slot
  a_commit_write :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> wr_en && diag);

  a_slot_steady :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !commit |=> !wr_en || $stable(
      wr_slot
  ));

  // Ring occupancy
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= 7'd64);

  a_ring_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= ring_used);

  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel |-> committed != '0);

  // Granule records and entry FIFO
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_count <= used_count && used_count <= 4'd8);

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_overflow);

  // Time each granule from its last column read to its commit. A granule read while no other
  // one waits for the drain and the input ring has room takes exactly gram_latency, which the
  // cycle estimate uses as its Kg(P).
  typedef struct {
    int cycle;
    int expected;
    bit alone;
  } read_t;

  int cycle;
  int timed;
  read_t reads[$];

  function automatic int padded(logic [1:0] psize);
    case (psize)
      PSIZE_2: return 2;
      PSIZE_4: return 4;
      default: return 8;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      timed <= 0;
      reads.delete();
    end else begin
      cycle <= cycle + 1;
      if (commit) begin
        if (reads.size() == 0) begin
          $error("dn_gram_chk: commit without a granule read");
        end else begin
          if (reads[0].alone) begin
            timed <= timed + 1;
            assert (cycle - reads[0].cycle == reads[0].expected)
            else
              $error(
                  "dn_gram_chk: granule committed %0d cycles after its last read, gram_latency is %0d",
                  cycle - reads[0].cycle,
                  reads[0].expected
              );
          end else begin
            assert (cycle - reads[0].cycle >= reads[0].expected)
            else
              $error(
                  "dn_gram_chk: granule committed %0d cycles after its last read, under gram_latency %0d",
                  cycle - reads[0].cycle,
                  reads[0].expected
              );
          end
          reads.pop_front();
        end
      end
      if (gs_take) begin
        reads.push_back('{cycle: cycle, expected: gram_latency(GRAM_MACS, padded(gs_psize)),
                        alone: (used_count == (fill_start ? 4'd0 : 4'd1)) && (ring_used < 7'd64)});
      end
    end
  end

  // A granule that waits for a ring slot starts its drain in the cycle after the release and
  // commits exactly P (P + 1) / 2 + GRAM_REFILL_CYCLES after it, the figure the cycle estimate
  // uses for a front held back by the input ring
  typedef struct {
    int freed;
    int expected;
  } refill_t;

  logic ring_wait_release;
  logic waiting_q;
  refill_t refill_due[$];
  int refills;

  assign ring_wait_release = rel && (ring_used == 7'd64) && (full_count != '0) && !drain_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      refill_due.delete();
      refills <= 0;
    end else begin
      waiting_q <= ring_wait_release;
      if (waiting_q) begin
        assert (drain_start)
        else $error("dn_gram_chk: drain of a waiting granule not started after the ring release");
      end
      if (drain_start) begin
        refill_due.push_back(
            '{freed: waiting_q ? cycle - 1 : -1,
            expected: (int'(drain_top) + 1) * (int'(drain_top) + 2) / 2 + GRAM_REFILL_CYCLES});
      end
      if (commit && refill_due.size() != 0) begin
        if (refill_due[0].freed >= 0) begin
          refills <= refills + 1;
          assert (cycle - refill_due[0].freed == refill_due[0].expected)
          else
            $error(
                "dn_gram_chk: waiting granule committed %0d cycles after the ring release, expected %0d",
                cycle - refill_due[0].freed,
                refill_due[0].expected
            );
        end
        void'(refill_due.pop_front());
      end
    end
  end

  final
    $display(
        "dn_gram_chk: %0d granules timed against gram_latency, %0d against GRAM_REFILL_CYCLES",
        timed,
        refills
    );

  c_refill :
  cover property (@(posedge clk) disable iff (!rst_n) ring_wait_release);

  c_read_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      gs_take && (used_count == (fill_start ? 4'd0 : 4'd1)) && (ring_used < 7'd64));

endmodule
