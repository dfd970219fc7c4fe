// Inverter block former and step sequencer

module dn_inv_seq
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int INV_II = 1
) (
    input logic clk,
    input logic rst_n,

    // Granule commits into the input ring, in ring order
    input logic              commit,
    input logic [SLOT_W-1:0] commit_slot,
    input logic [       1:0] commit_psize,
    input logic              commit_block_last,
    input logic              close_valid,
    input logic [SLOT_W-1:0] close_slot,
    input logic [  GIDX_W:0] close_count,

    // Output ring space
    input  logic             out_rel,
    output logic [RSLOT_W:0] out_reserved,

    // Granule issue
    output logic               issue_valid,
    output logic [ STEP_W-1:0] issue_step,
    output logic [GSLOT_W-1:0] issue_gidx,
    output logic [RSLOT_W-1:0] issue_in_slot,
    output logic [RSLOT_W-1:0] issue_out_slot,
    output logic               issue_step_last,

    // Step timing, observed by the bound checker
    output logic              step_start,
    output logic [ GSLOT_W:0] step_count,
    output logic [STEP_W-1:0] step_id
);

  localparam int N_W = GSLOT_W + 1;
  localparam int II_W = (INV_II > 1) ? $clog2(INV_II) : 1;
  localparam int ALPHA = alpha_of(INV_II);
  localparam int WAIT_W = $clog2(ALPHA + 1);
  localparam int DESC_W = N_W + 2;
  localparam int CLOSE_DEPTH = 4;
  localparam int CLOSE_W = $clog2(CLOSE_DEPTH);

  // The serial units and the cycle estimate are defined for these values only
  if (!(INV_II inside {1, 2, 4, 8, SERIAL_II})) begin : g_ii_check
    $error("INV_II must be 1, 2, 4, 8 or 64");
  end

  // Blocks take consecutive ring slots, so a descriptor needs no start slot
  typedef struct packed {
    logic [N_W-1:0] count;
    logic [1:0] psize;
  } block_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GIDX_W:0] count;
  } close_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ISSUE,
    ST_WAIT
  } state_e;

  // Open block being formed from commits
  logic open_valid_q;
  logic close_now_q;
  logic [N_W-1:0] open_count_q;
  logic [1:0] open_psize_q;
  logic [SLOT_W-1:0] open_slot_q;

  // Commits seen for the newest slot, and the closes that still wait for some, oldest first
  logic [SLOT_W-1:0] cur_slot_q;
  logic [GIDX_W:0] cur_count_q;
  logic cur_closed_q;
  close_t close_q[CLOSE_DEPTH];
  logic [CLOSE_W-1:0] close_rd_q;
  logic [CLOSE_W-1:0] close_wr_q;
  logic [CLOSE_W:0] close_used_q;
  logic close_wait;
  close_t close_head;
  logic close_push;
  logic close_pop;

  // Closed blocks
  logic push;
  block_t push_desc;
  logic [RSLOT_W-1:0] fifo_wr_q;
  logic [RSLOT_W-1:0] fifo_rd_q;
  logic [RSLOT_W:0] fifo_count_q;
  logic fifo_read;
  logic [DESC_W-1:0] fifo_rdata;
  logic head_valid_q;
  block_t head;
  logic pop;

  // Step issue
  state_e state_q;
  logic [RSLOT_W-1:0] next_start_q;
  logic [RSLOT_W-1:0] blk_start_q;
  logic [N_W-1:0] blk_count_q;
  logic [STEP_W-1:0] step_q;
  logic [N_W-1:0] gran_q;
  logic [II_W-1:0] sub_q;
  logic [WAIT_W-1:0] wait_q;
  logic [RSLOT_W-1:0] out_base_q;
  logic [RSLOT_W-1:0] out_alloc_q;
  logic [RSLOT_W:0] reserved_q;
  logic issue_now;
  logic last_gran;
  logic step_is_last;

  // Close the open block at the slot's announced count. Granules reach the ring in slot
  // order, so a commit belongs to the oldest waiting close, and a later close counts only
  // granules that come after it, even when its slot number is the same.
  logic close_hit;
  logic head_hit;
  logic head_passed;
  logic [GIDX_W:0] count_after;

  assign close_wait = close_used_q != '0;
  assign close_head = close_q[close_rd_q];

  always_comb begin
    count_after = cur_count_q;
    if (commit) begin
      count_after = ((commit_slot == cur_slot_q) && !cur_closed_q) ? cur_count_q + 1'b1
          : (GIDX_W + 1)'(1);
    end
    head_hit = commit && close_wait && close_head.slot == commit_slot
        && close_head.count == count_after;
    close_hit = head_hit || (commit && !close_wait && close_valid && close_slot == commit_slot
        && close_count == count_after);
  end

  // Drop a waiting close once a granule of a later slot arrives (slot difference 1 to 127),
  // so a miscount cannot hold back the closes behind it
  logic [SLOT_W-1:0] slot_ahead;
  assign slot_ahead = commit_slot - close_head.slot;
  assign head_passed = commit && close_wait && slot_ahead != '0 && !slot_ahead[SLOT_W-1];
  assign close_pop = head_hit || head_passed;

  // Form blocks, at most one push per cycle. A block that ends on the same
  // commit that closes the one before it is pushed on the next cycle.
  logic ends;
  logic open_valid_d;
  logic close_now_d;
  block_t open_d;
  logic [SLOT_W-1:0] open_slot_d;
  logic close_now_match;

  assign ends = commit_block_last || close_hit;
  assign close_now_match = close_valid && !close_wait && !cur_closed_q
      && close_slot == cur_slot_q && close_count == cur_count_q;

  always_comb begin
    block_t fresh;
    fresh = '{count: N_W'(1), psize: commit_psize};
    push = 1'b0;
    push_desc = '{count: open_count_q, psize: open_psize_q};
    open_valid_d = open_valid_q;
    open_d = push_desc;
    open_slot_d = open_slot_q;
    close_now_d = 1'b0;
    if (close_now_q) begin
      push = 1'b1;
      open_valid_d = commit;
      open_d = fresh;
      open_slot_d = commit_slot;
      close_now_d = commit && ends;
    end else if (commit && open_valid_q && (commit_psize != open_psize_q
                                            || commit_slot != open_slot_q)) begin
      push = 1'b1;
      open_d = fresh;
      open_slot_d = commit_slot;
      close_now_d = ends;
    end else if (commit && open_valid_q) begin
      open_d.count = open_count_q + 1'b1;
      if (ends || open_count_q == N_W'(GRAN_BLOCK - 1)) begin
        push = 1'b1;
        push_desc.count = open_count_q + 1'b1;
        open_valid_d = 1'b0;
      end
    end else if (commit) begin
      if (ends) begin
        push = 1'b1;
        push_desc = fresh;
      end else begin
        open_valid_d = 1'b1;
        open_d = fresh;
        open_slot_d = commit_slot;
      end
    end else if (open_valid_q && close_now_match) begin
      push = 1'b1;
      open_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      close_now_q  <= 1'b0;
      cur_slot_q   <= '0;
      cur_count_q  <= '0;
      cur_closed_q <= 1'b0;
      close_rd_q   <= '0;
      close_wr_q   <= '0;
      close_used_q <= '0;
    end else begin
      open_valid_q <= open_valid_d;
      close_now_q  <= close_now_d;
      if (commit) begin
        cur_slot_q  <= commit_slot;
        cur_count_q <= count_after;
      end

      // Start a new count after the close of the slot's granules. The next slot with granules
      // can carry the same number once the slot numbers come round after a pause.
      if (commit) begin
        cur_closed_q <= close_hit;
      end else if (close_now_match && close_count != '0) begin
        cur_closed_q <= 1'b1;
      end

      // Queue the closes announced before their granules are all in the ring
      close_wr_q <= close_wr_q + CLOSE_W'(close_push);
      close_rd_q <= close_rd_q + CLOSE_W'(close_pop);
      close_used_q <= close_used_q + (CLOSE_W + 1)'(close_push) - (CLOSE_W + 1)'(close_pop);
    end
  end

  // Keep a close when the queue has room. One that finds it full is not kept, and its
  // last block then ends at the next granule of another slot number.
  assign close_push = close_valid && close_count != '0 && !(close_hit && !head_hit)
      && !(close_now_match && !commit)
      && (close_used_q != (CLOSE_W + 1)'(CLOSE_DEPTH) || close_pop);

  always_ff @(posedge clk) begin
    if (close_push) begin
      close_q[close_wr_q] <= '{slot: close_slot, count: close_count};
    end
  end

  always_ff @(posedge clk) begin
    open_count_q <= open_d.count;
    open_psize_q <= open_d.psize;
    open_slot_q  <= open_slot_d;
  end

  // Block descriptor FIFO, never more blocks than ring granules
  dn_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(IRING_DEPTH)
  ) u_blocks (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(fifo_wr_q),
      .wr_data(push_desc),
      .rd_en  (fifo_read),
      .rd_addr(fifo_rd_q),
      .rd_data(fifo_rdata)
  );

  assign fifo_read = (fifo_count_q != '0) && (!head_valid_q || pop);
  assign head = block_t'(fifo_rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
      fifo_count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      fifo_wr_q <= fifo_wr_q + RSLOT_W'(push);
      fifo_rd_q <= fifo_rd_q + RSLOT_W'(fifo_read);
      fifo_count_q <= fifo_count_q + (RSLOT_W + 1)'(push) - (RSLOT_W + 1)'(fifo_read);
      if (fifo_read) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Start a block when its output slots can be reserved
  assign pop = (state_q == ST_IDLE) && head_valid_q
      && (reserved_q + (RSLOT_W + 1)'(head.count) <= (RSLOT_W + 1)'(IRING_DEPTH));

  assign step_is_last = STEP_LAST[step_q];
  assign issue_now = (state_q == ST_ISSUE) && (sub_q == II_W'(INV_II - 1));
  assign last_gran = (gran_q == blk_count_q - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      next_start_q <= '0;
      out_alloc_q <= '0;
      reserved_q <= '0;
      sub_q <= '0;
      gran_q <= '0;
      wait_q <= '0;
      step_q <= '0;
    end else begin
      reserved_q <= reserved_q + (pop ? (RSLOT_W + 1)'(head.count) : '0) - (RSLOT_W + 1)'(out_rel);
      case (state_q)
        ST_IDLE: begin
          if (pop) begin
            blk_start_q <= next_start_q;
            next_start_q <= next_start_q + RSLOT_W'(head.count);
            blk_count_q <= head.count;
            step_q <= first_step(head.psize);
            out_base_q <= out_alloc_q;
            out_alloc_q <= out_alloc_q + RSLOT_W'(head.count);
            gran_q <= '0;
            sub_q <= '0;
            state_q <= ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          sub_q <= issue_now ? '0 : sub_q + 1'b1;
          if (issue_now) begin
            gran_q <= gran_q + 1'b1;
            if (last_gran) begin
              gran_q <= '0;
              if (step_is_last) begin
                state_q <= ST_IDLE;
              end else begin
                step_q  <= step_q + 1'b1;
                wait_q  <= WAIT_W'(ALPHA - 1);
                state_q <= ST_WAIT;
              end
            end
          end
        end
        default: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == '0) begin
            state_q <= ST_ISSUE;
          end
        end
      endcase
    end
  end

  assign issue_valid = issue_now;
  assign issue_step = step_q;
  assign issue_gidx = GSLOT_W'(gran_q);
  assign issue_in_slot = blk_start_q + RSLOT_W'(gran_q);
  assign issue_out_slot = out_base_q + RSLOT_W'(gran_q);
  assign issue_step_last = last_gran;
  assign out_reserved = reserved_q;

  assign step_start = (state_q == ST_ISSUE) && (gran_q == '0) && (sub_q == '0);
  assign step_count = blk_count_q;
  assign step_id = step_q;

endmodule
