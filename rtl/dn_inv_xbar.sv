// Inverter datapath and step-driven interconnect

module dn_inv_xbar
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter  int PB = 4,
    localparam int NB = PB * (PB + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // Granule issued this cycle
    input dn_ctrl_t issue,

    // Operand memories, one cycle after issue
    input dn_blk_t [     NB-1:0]      ring_blk,
    input logic    [FLOOR_W-1:0]      ring_floor,
    input dn_blk_t [  NBANK-1:0][3:0] bank_blk,

    // Results, ALPHA cycles after issue
    output dn_ctrl_t              done,
    output dn_blk_t  [NWRITE-1:0] done_blk,
    output logic                  done_flag,

    // Control of the granule one cycle before its results
    output dn_ctrl_t pre_done
);

  localparam int FDEPTH = unit_start(U_ADD_B) - FETCH_LAT + 1;
  localparam int LDEPTH = unit_start(U_INV_B) - FETCH_LAT + 1;
  localparam int RDEPTH = ALPHA - unit_done(U_INV_A) + 1;
  localparam dn_blk_t ZERO_BLK = '{exp: BEXP_MIN, ent: '0};

  dn_ctrl_t ctrl_q[1:ALPHA];
  dn_blk_t fetch_q[NFETCH][FDEPTH];
  logic [FLOOR_W-1:0] floor_q[LDEPTH];
  logic [NUNIT-1:0] unit_valid;
  dn_blk_t unit_out[NUNIT];
  logic [NUNIT-1:0] unit_out_valid;
  dn_blk_t res_q[NUNIT][1:RDEPTH];
  logic [1:0] inv_flag;
  logic flag_a_q[unit_done(U_INV_A)+1:ALPHA];
  logic flag_b_q[unit_done(U_INV_B)+1:ALPHA];

  // Delay of a result from its unit to a consumer starting at cycle t
  function automatic int result_tap(int u, int t);
    int d;
    d = t - unit_done(u);
    return (d < 0) ? 0 : d;
  endfunction

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= ALPHA; i++) begin
        ctrl_q[i].valid <= 1'b0;
      end
    end else begin
      ctrl_q[1].valid <= issue.valid;
      for (int i = 2; i <= ALPHA; i++) begin
        ctrl_q[i].valid <= ctrl_q[i-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    {ctrl_q[1].step, ctrl_q[1].gidx, ctrl_q[1].in_slot, ctrl_q[1].out_slot, ctrl_q[1].step_last} <=
        {
      issue.step, issue.gidx, issue.in_slot, issue.out_slot, issue.step_last
    };
    for (int i = 2; i <= ALPHA; i++) begin
      {ctrl_q[i].step, ctrl_q[i].gidx, ctrl_q[i].in_slot, ctrl_q[i].out_slot, ctrl_q[i].step_last} <=
          {
        ctrl_q[i-1].step,
        ctrl_q[i-1].gidx,
        ctrl_q[i-1].in_slot,
        ctrl_q[i-1].out_slot,
        ctrl_q[i-1].step_last
      };
    end
  end

  // Each stage reads only its own fields of the step entry
  /* verilator lint_off UNUSEDSIGNAL */

  // Select fetched operands and carry them to every unit start
  always_ff @(posedge clk) begin
    dn_step_t s;
    s = step_entry(ctrl_q[1].step);
    for (int k = 0; k < NFETCH; k++) begin
      dn_fetch_t f;
      int r;
      int c;
      f = s.fetch[k];
      r = int'(f.blk[3:2]);
      c = int'(f.blk[1:0]);
      fetch_q[k][0] <= ZERO_BLK;
      if (f.kind == FETCH_RING && r < PB && c < PB && r <= c) begin
        fetch_q[k][0] <= ring_blk[upper_index(PB, r, c)];
      end else if (f.kind == FETCH_BANK && int'(f.bank) < NBANK) begin
        fetch_q[k][0] <= bank_blk[f.bank][{f.blk[2], f.blk[0]}];
      end
      for (int d = 1; d < FDEPTH; d++) begin
        fetch_q[k][d] <= fetch_q[k][d-1];
      end
    end
    floor_q[0] <= ring_floor;
    for (int d = 1; d < LDEPTH; d++) begin
      floor_q[d] <= floor_q[d-1];
    end
  end

  // Units in chain order, each with its own operand select
  for (genvar u = 0; u < NUNIT; u++) begin : g_unit
    localparam int T = unit_start(u);
    localparam int FTAP = T - FETCH_LAT;
    dn_step_t s;
    dn_blk_t  unit_in[3];

    assign s = step_entry(ctrl_q[T].step);
    assign unit_valid[u] = ctrl_q[T].valid && s.src[u][0].kind != SRC_NONE;

    always_comb begin
      for (int p = 0; p < 3; p++) begin
        dn_src_t src;
        src = s.src[u][p];
        unit_in[p] = ZERO_BLK;
        if (src.kind == SRC_FETCH) begin
          unit_in[p] = fetch_q[src.idx][FTAP];
        end else if (src.kind == SRC_UNIT) begin
          for (int v = 0; v < u; v++) begin
            if (int'(src.idx) == v) begin
              unit_in[p] = (result_tap(v, T) == 0) ? unit_out[v] : res_q[v][result_tap(v, T)];
            end
          end
        end
      end
    end

    if (u == U_INV_A || u == U_INV_B) begin : g_inv
      dn_inv2 u_inv2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_valid[u]),
          .in_blk   (unit_in[0]),
          .in_floor (floor_q[FTAP]),
          .out_valid(unit_out_valid[u]),
          .out_blk  (unit_out[u]),
          .out_flag (inv_flag[u/U_INV_B])
      );
    end else if (u == U_ADD_A || u == U_ADD_B) begin : g_add
      dn_add2 u_add2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_valid[u]),
          .in_x     (unit_in[0]),
          .in_sx    (s.op[u][0]),
          .in_y     (unit_in[1]),
          .in_sy    (s.op[u][1]),
          .in_w     (unit_in[2]),
          .in_sw    (s.op[u][2]),
          .out_valid(unit_out_valid[u]),
          .out_blk  (unit_out[u])
      );
    end else begin : g_mul
      dn_mul2 u_mul2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_valid[u]),
          .in_x     (unit_in[0]),
          .in_opx   (s.op[u][0]),
          .in_y     (unit_in[1]),
          .in_opy   (s.op[u][1]),
          .out_valid(unit_out_valid[u]),
          .out_blk  (unit_out[u])
      );
    end
  end

  // Result delay lines, tapped by later units and by the writes
  always_ff @(posedge clk) begin
    for (int u = 0; u < NUNIT; u++) begin
      res_q[u][1] <= unit_out[u];
      for (int d = 2; d <= RDEPTH; d++) begin
        res_q[u][d] <= res_q[u][d-1];
      end
    end
  end

  // Near-singular flags of both inverters, carried to the write
  always_ff @(posedge clk) begin
    flag_a_q[unit_done(U_INV_A)+1] <= inv_flag[0] && unit_out_valid[U_INV_A];
    flag_b_q[unit_done(U_INV_B)+1] <= inv_flag[1] && unit_out_valid[U_INV_B];
    for (int d = unit_done(U_INV_A) + 2; d <= ALPHA; d++) begin
      flag_a_q[d] <= flag_a_q[d-1];
    end
    for (int d = unit_done(U_INV_B) + 2; d <= ALPHA; d++) begin
      flag_b_q[d] <= flag_b_q[d-1];
    end
  end

  // Results selected for the step's writes
  always_comb begin
    dn_step_t s;
    s = step_entry(ctrl_q[ALPHA].step);
    for (int w = 0; w < NWRITE; w++) begin
      done_blk[w] = ZERO_BLK;
      for (int v = 0; v < NUNIT; v++) begin
        if (int'(s.write[w].unit) == v) begin
          done_blk[w] = (unit_done(v) == ALPHA) ? unit_out[v] : res_q[v][result_tap(v, ALPHA)];
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign done = ctrl_q[ALPHA];
  assign pre_done = ctrl_q[ALPHA-1];
  assign done_flag = flag_a_q[ALPHA] || flag_b_q[ALPHA];

endmodule
