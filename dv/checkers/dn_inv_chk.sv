// Inverter step timing and ring checks

module dn_inv_chk
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int INV_II = 1
) (
    input logic clk,
    input logic rst_n,

    // Step timing
    input logic             block_push,
    input logic             block_commit,
    input logic [      1:0] seq_state,
    input logic             seq_queued,
    input logic [GSLOT_W:0] block_count,
    input logic             block_pop,
    input logic             head_valid,
    input logic [GSLOT_W:0] head_count,
    input logic             issue_valid,
    input logic             step_start,
    input logic [GSLOT_W:0] step_count,
    input logic             step_end,

    // Intake closes
    input logic              close_valid,
    input logic [  GIDX_W:0] close_count,
    input logic              close_wait,
    input logic              close_push,
    input logic              close_pop,
    input logic              close_full,
    input logic [  GIDX_W:0] close_counted,

    // Feedback banks
    input logic [NBANK-1:0] bank_rd,
    input logic [NBANK-1:0] bank_we,

    // Input ring
    input logic               aring_commit,
    input logic [RSLOT_W-1:0] aring_slot,
    input logic               aring_rel,

    // Output ring
    input logic                     gran_done,
    input logic                     iring_avail,
    input logic                     iring_rel,
    input dn_gran_hdr_t             iring_hdr,
    input logic         [RSLOT_W:0] out_reserved,
    input logic         [RSLOT_W:0] out_ready
);

  localparam int ALPHA = alpha_of(INV_II);
  localparam int MAX_OPEN = ALPHA + 2;

  int cycle;
  int last_issue;
  int due[$];
  int ring_fill;
  logic [RSLOT_W-1:0] next_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Every step ends exactly n * INV_II + alpha cycles after it starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due.delete();
    end else begin
      if (step_start) begin
        assert (int'(step_count) >= 1 && int'(step_count) <= GRAN_BLOCK)
        else $error("dn_inv_chk: step of %0d granules", step_count);
        due.push_back(cycle + int'(step_count) * INV_II + ALPHA - 1);
      end
      if (step_end) begin
        assert (due.size() != 0)
        else $error("dn_inv_chk: step end without a start");
        if (due.size() != 0) begin
          assert (cycle == due[0])
          else $error("dn_inv_chk: step ended at cycle %0d, expected %0d", cycle, due[0]);
          due.pop_front();
        end
      end
      assert (due.size() <= MAX_OPEN)
      else $error("dn_inv_chk: %0d steps in flight", due.size());
    end
  end

  // Issues come at least INV_II cycles apart, which the delay lines and the
  // issue windows of the interconnect rely on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_issue <= -INV_II;
    end else if (issue_valid) begin
      last_issue <= cycle;
      assert (cycle - last_issue >= INV_II)
      else $error("dn_inv_chk: issue %0d cycles after the one before", cycle - last_issue);
    end
  end

  // Input ring occupancy stays within the ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_fill <= 0;
    end else begin
      ring_fill <= ring_fill + int'(aring_commit) - int'(aring_rel);
      assert (ring_fill + int'(aring_commit) - int'(aring_rel) >= 0)
      else $error("dn_inv_chk: input ring released more granules than committed");
      assert (ring_fill + int'(aring_commit) - int'(aring_rel) <= IRING_DEPTH)
      else $error("dn_inv_chk: input ring over %0d granules", IRING_DEPTH);
    end
  end

  // Granules are committed in ring order, which the inverter reads back by count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_slot <= '0;
    end else if (aring_commit) begin
      next_slot <= next_slot + 1'b1;
      assert (aring_slot == next_slot)
      else $error("dn_inv_chk: commit to ring slot %0d, expected %0d", aring_slot, next_slot);
    end
  end

  // Queue every close with granules that comes while an older one waits
  property p_close_kept;
    @(posedge clk) disable iff (!rst_n) close_valid && close_count != '0 && close_wait
        |-> close_push;
  endproperty
  assert property (p_close_kept)
  else $error("dn_inv_chk: close with granules not queued behind a waiting close");

  // Never push into a full close queue, which would overwrite its oldest close
  property p_close_room;
    @(posedge clk) disable iff (!rst_n) close_push && close_full |-> close_pop;
  endproperty
  assert property (p_close_room)
  else $error("dn_inv_chk: close queue overflow");

  // A close of the open intake counts at least the granules already committed for it, because
  // the closes reach the inverter before any granule of a later intake
  property p_close_order;
    @(posedge clk) disable iff (!rst_n) close_valid && !close_wait
        |-> int'(close_count) >= int'(close_counted) + int'(aring_commit);
  endproperty
  assert property (p_close_order)
  else
    $error(
        "dn_inv_chk: close of %0d granules after %0d were committed for its intake",
        close_count,
        int'(close_counted) + int'(aring_commit)
    );

  // Record the deepest close queue
  int close_depth;
  int close_depth_max = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_depth <= 0;
    end else begin
      close_depth <= close_depth + int'(close_push) - int'(close_pop);
      if (close_depth > close_depth_max) begin
        close_depth_max <= close_depth;
      end
    end
  end

  // A bank is read or written in one cycle, never both
  property p_bank_one_port;
    @(posedge clk) disable iff (!rst_n) (bank_rd & bank_we) == '0;
  endproperty
  assert property (p_bank_one_port)
  else $error("dn_inv_chk: bank read and written in one cycle");

  // Output ring head handshake
  property p_rel_avail;
    @(posedge clk) disable iff (!rst_n) iring_rel |-> iring_avail;
  endproperty
  assert property (p_rel_avail)
  else $error("dn_inv_chk: release without an available granule");

  property p_head_held;
    @(posedge clk) disable iff (!rst_n) iring_avail && !iring_rel |=> iring_avail && $stable(
        iring_hdr
    );
  endproperty
  assert property (p_head_held)
  else $error("dn_inv_chk: head granule changed before its release");

  property p_out_space;
    @(posedge clk) disable iff (!rst_n) out_ready <= out_reserved && int'(out_reserved) <= IRING_DEPTH;
  endproperty
  assert property (p_out_space)
  else $error("dn_inv_chk: output ring holds %0d ready of %0d reserved", out_ready, out_reserved);

  property p_reset_quiet;
    @(posedge clk) !rst_n |=> !iring_avail;
  endproperty
  assert property (p_reset_quiet)
  else $error("dn_inv_chk: output ring available during reset");

  // A block closed by a commit into an idle sequencer with output ring room starts its first
  // step exactly INV_OPEN_CYCLES later, and any block no sooner
  int closed[$];
  bit closed_alone[$];
  logic popped;
  logic block_alone;

  // The sequencer is idle in state 0
  assign block_alone = block_commit && (seq_state == 2'd0) && !seq_queued
      && (int'(out_reserved) + int'(block_count) <= IRING_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed.delete();
      closed_alone.delete();
      popped <= 1'b0;
      blocks_timed <= 0;
    end else begin
      popped <= block_pop;
      assert (!popped || step_start)
      else $error("dn_inv_chk: block taken without a first step");
      if (popped) begin
        assert (closed.size() != 0)
        else $error("dn_inv_chk: block started without a close");
        if (closed.size() != 0) begin
          if (closed_alone[0]) begin
            blocks_timed <= blocks_timed + 1;
            assert (cycle - closed[0] == INV_OPEN_CYCLES)
            else
              $error(
                  "dn_inv_chk: first step %0d cycles after the closing commit, INV_OPEN_CYCLES is %0d",
                  cycle - closed[0],
                  INV_OPEN_CYCLES
              );
          end else begin
            assert (cycle - closed[0] >= INV_OPEN_CYCLES)
            else
              $error(
                  "dn_inv_chk: first step %0d cycles after the block close, under INV_OPEN_CYCLES %0d",
                  cycle - closed[0],
                  INV_OPEN_CYCLES
              );
          end
          closed.pop_front();
          closed_alone.pop_front();
        end
      end
      if (block_push) begin
        closed.push_back(cycle);
        closed_alone.push_back(block_alone);
      end
    end
  end

  // Release the input ring slot of a granule exactly INV_FREE_CYCLES after its last result
  a_free_time :
  assert property (@(posedge clk) disable iff (!rst_n) gran_done |-> ##INV_FREE_CYCLES aring_rel);

  a_free_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      aring_rel |-> $past(gran_done, INV_FREE_CYCLES));

  // Start a block that waits only for output ring room exactly INV_ROOM_CYCLES after the
  // release that makes the room
  logic room_made;

  assign room_made = iring_rel && (seq_state == 2'd0) && head_valid
      && (int'(out_reserved) + int'(head_count) == IRING_DEPTH + 1);

  a_room_time :
  assert property (@(posedge clk) disable iff (!rst_n) room_made |-> ##INV_ROOM_CYCLES step_start);

  c_room_made :
  cover property (@(posedge clk) disable iff (!rst_n) room_made);

  int rooms_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rooms_timed <= 0;
    end else if (room_made) begin
      rooms_timed <= rooms_timed + 1;
    end
  end

  // A result that enters an empty output ring heads it exactly IRING_HANDOFF - 1 cycles later.
  // An idle filter that must first acquire a bank starts the head granule one cycle after that,
  // which dn_filt_chk checks.
  int head_due;
  int heads_timed;
  int blocks_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_due <= -1;
      heads_timed <= 0;
    end else begin
      if (head_due >= 0 && cycle < head_due) begin
        assert (!iring_avail)
        else $error("dn_inv_chk: result at the ring head before IRING_HANDOFF - 1");
      end else if (head_due >= 0) begin
        assert (iring_avail)
        else
          $error(
              "dn_inv_chk: result not at the ring head %0d cycles after it, IRING_HANDOFF - 1",
              IRING_HANDOFF - 1
          );
        head_due <= -1;
        heads_timed <= heads_timed + 1;
      end
      if (gran_done && out_ready == '0 && !iring_avail) begin
        head_due <= cycle + IRING_HANDOFF - 1;
      end
    end
  end

  final begin
    $display(
        "dn_inv_chk: %0d blocks timed against INV_OPEN_CYCLES, %0d against INV_ROOM_CYCLES, %0d results against IRING_HANDOFF",
        blocks_timed,
        rooms_timed,
        heads_timed
    );
    $display("dn_inv_chk: at most %0d closes queued", close_depth_max);
  end

  c_head_timed :
  cover property (@(posedge clk) disable iff (!rst_n) gran_done && out_ready == '0 && !iring_avail);

  c_block_alone :
  cover property (@(posedge clk) disable iff (!rst_n) block_push && block_alone);

endmodule
