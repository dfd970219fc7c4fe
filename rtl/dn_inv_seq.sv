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
    input logic [       1:0] commit_psize,
    input logic              commit_block_last,
    input logic              close_valid,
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
  // Size the close queue by the granules that can be counted by a close and not yet be in
  // the ring, because every queued close waits for at least one of its own. They are at most
  // 2 in the granule store (with the one in the dn_hin stage register), 1 staged, 1 in the
  // MAC pass and 2 in the output buffers of dn_wht, 8 dn_gram records and the dn_gram ring
  // write register, 15 at every build size. The depth is the next power of two.
  localparam int CLOSE_DEPTH = 16;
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

  // Commits counted toward the oldest close that waits for granules, or toward the open
  // intake, and the closes that wait, oldest first
  logic [GIDX_W:0] cur_count_q;
  logic [GIDX_W:0] close_q[CLOSE_DEPTH];
  logic [CLOSE_W-1:0] close_rd_q;
  logic [CLOSE_W-1:0] close_wr_q;
  logic [CLOSE_W:0] close_used_q;
  logic close_wait;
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

  // Close the open block at the count of the close its commit belongs to. Every close of an
  // earlier intake arrives before a granule of a later one is committed, so a commit belongs
  // to the oldest waiting close, or with none waiting to the intake still open.
  logic [GIDX_W:0] count_after;
  logic head_hit;
  logic close_match;
  logic close_hit;
  logic close_now_match;

  assign close_wait = close_used_q != '0;
  assign count_after = cur_count_q + (GIDX_W + 1)'(commit);
  assign head_hit = commit && close_wait && close_q[close_rd_q] == count_after;
  assign close_match = close_valid && !close_wait && close_count != '0
      && close_count == count_after;
  assign close_hit = head_hit || (commit && close_match);
  assign close_now_match = close_match && !commit;
  assign close_pop = head_hit;

  // Queue every close that still waits for granules. A close with none needs no entry.
  assign close_push = close_valid && close_count != '0 && !close_match;

  // Form blocks, at most one push per cycle. A block that ends on the same
  // commit that closes the one before it is pushed on the next cycle.
  logic ends;
  logic open_valid_d;
  logic close_now_d;
  block_t open_d;

  assign ends = commit_block_last || close_hit;

  always_comb begin
    block_t fresh;
    fresh = '{count: N_W'(1), psize: commit_psize};
    push = 1'b0;
    push_desc = '{count: open_count_q, psize: open_psize_q};
    open_valid_d = open_valid_q;
    open_d = push_desc;
    close_now_d = 1'b0;
    if (close_now_q) begin
      push = 1'b1;
      open_valid_d = commit;
      open_d = fresh;
      close_now_d = commit && ends;
    end else if (commit && open_valid_q && commit_psize != open_psize_q) begin
      push = 1'b1;
      open_d = fresh;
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
      cur_count_q  <= '0;
      close_rd_q   <= '0;
      close_wr_q   <= '0;
      close_used_q <= '0;
    end else begin
      open_valid_q <= open_valid_d;
      close_now_q  <= close_now_d;

      // Count the commits of the next intake from the one after a close is met
      if (close_hit || close_now_match) begin
        cur_count_q <= '0;
      end else begin
        cur_count_q <= count_after;
      end

      close_wr_q <= close_wr_q + CLOSE_W'(close_push);
      close_rd_q <= close_rd_q + CLOSE_W'(close_pop);
      close_used_q <= close_used_q + (CLOSE_W + 1)'(close_push) - (CLOSE_W + 1)'(close_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (close_push) begin
      close_q[close_wr_q] <= close_count;
    end
  end

  always_ff @(posedge clk) begin
    open_count_q <= open_d.count;
    open_psize_q <= open_d.psize;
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
