// Inverter step programs and datapath timing

package dn_inv_pkg;
  import dn_pkg::*;

  // 2x2 block of 24-bit complex mantissas, entries (0,0) (0,1) (1,0) (1,1)
  localparam int ENT_W = 2 * MANT_W;

  typedef struct packed {
    logic signed [BEXP_W-1:0] exp;
    logic [3:0][ENT_W-1:0] ent;
  } dn_blk_t;

  localparam int BLK_W = $bits(dn_blk_t);

  // Wide exponent before the range clamp
  localparam int XEXP_W = 13;
  localparam logic [MANT_W-1:0] MANT_FS = 24'h7F_FFFF;

  // Clamp a normalized block to the 10-bit exponent range. A block below the
  // range, or all zero, becomes zero at BEXP_MIN. A block above it goes to full
  // scale at BEXP_MAX and keeps the sign of each component.
  function automatic dn_blk_t exp_clamp(input logic [3:0][ENT_W-1:0] ent,
                                        input logic signed [XEXP_W-1:0] e, input logic zero);
    dn_blk_t b;
    b.ent = ent;
    b.exp = BEXP_W'(e);
    if (zero || int'(e) < int'(BEXP_MIN) + 1) begin
      b.ent = '0;
      b.exp = BEXP_MIN;
    end else if (int'(e) > int'(BEXP_MAX)) begin
      b.exp = BEXP_MAX;
      for (int i = 0; i < 8; i++) begin
        logic [MANT_W-1:0] m;
        m = ent[i/2][(i%2)*MANT_W+:MANT_W];
        if (m != '0) begin
          b.ent[i/2][(i%2)*MANT_W+:MANT_W] = m[MANT_W-1] ? -MANT_FS : MANT_FS;
        end
      end
    end
    return b;
  endfunction

  // Unit latencies at INV_II = 1, input port to registered output
  localparam int INV2_LAT = 19;
  localparam int MUL2_LAT = 9;
  localparam int ADD2_LAT = 9;

  // From INV_II = SERIAL_II on, each unit runs a single multiplier or a
  // single alignment lane over the whole granule and normalizes one
  // component per cycle. These are its latencies there.
  localparam int SERIAL_II = 64;
  localparam int INV2_SERIAL_LAT = 49;
  localparam int MUL2_SERIAL_LAT = 78;
  localparam int ADD2_SERIAL_LAT = 40;

  // Below SERIAL_II a unit at INV_II = k takes k cycles to work through the
  // entries of one granule, and each extra cycle adds one to its latency.
  // INV2 has three determinant products and four adjugate products to spread.
  function automatic int serial_phases(int inv_ii, int entries);
    return (inv_ii < entries) ? inv_ii : entries;
  endfunction

  function automatic int inv2_lat(int inv_ii);
    if (inv_ii >= SERIAL_II) begin
      return INV2_SERIAL_LAT;
    end
    return INV2_LAT + serial_phases(inv_ii, 3) + serial_phases(inv_ii, 4) - 2;
  endfunction

  function automatic int mul2_lat(int inv_ii);
    if (inv_ii >= SERIAL_II) begin
      return MUL2_SERIAL_LAT;
    end
    return MUL2_LAT + serial_phases(inv_ii, 8) - 1;
  endfunction

  function automatic int add2_lat(int inv_ii);
    if (inv_ii >= SERIAL_II) begin
      return ADD2_SERIAL_LAT;
    end
    return ADD2_LAT + serial_phases(inv_ii, 8) - 1;
  endfunction

  // Floor mantissa rhaz(F, E), limited to [1, full scale]
  function automatic logic [MANT_W-1:0] floor_mant(input logic [FLOOR_W-1:0] f,
                                                   input logic signed [BEXP_W-1:0] e);
    logic [2*MANT_W-1:0] m;
    logic [2*MANT_W-1:0] t;
    if (e > 0) begin
      if (e > 10'sd26) begin
        m = '0;
      end else begin
        t = (2 * MANT_W)'(f >> (e - 1));
        m = (t + 1'b1) >> 1;
      end
    end else if (e < -10'sd24) begin
      m = (f != '0) ? {(2 * MANT_W) {1'b1}} : '0;
    end else begin
      m = (2 * MANT_W)'(f) << (-e);
    end
    if (m == '0) begin
      return MANT_W'(1);
    end
    return (m > (2 * MANT_W)'(MANT_FS)) ? MANT_FS : m[MANT_W-1:0];
  endfunction

  // Datapath slots in chain order
  localparam int NUNIT = 8;
  localparam int U_INV_A = 0;
  localparam int U_MUL_A = 1;
  localparam int U_MUL_B = 2;
  localparam int U_ADD_A = 3;
  localparam int U_INV_B = 4;
  localparam int U_MUL_C = 5;
  localparam int U_MUL_D = 6;
  localparam int U_ADD_B = 7;

  function automatic int unit_lat(int u, int inv_ii);
    case (u)
      U_INV_A, U_INV_B: return inv2_lat(inv_ii);
      U_ADD_A, U_ADD_B: return add2_lat(inv_ii);
      default: return mul2_lat(inv_ii);
    endcase
  endfunction

  // Fetch registers land two cycles after issue (RAM read, then operand select)
  localparam int FETCH_LAT = 2;

  // Cycle, counted from issue, at which each unit sees its operands
  function automatic int unit_start(int u, int inv_ii);
    int t;
    t = FETCH_LAT;
    for (int v = 0; v < u; v++) begin
      t += unit_lat(v, inv_ii);
    end
    return t;
  endfunction

  function automatic int unit_done(int u, int inv_ii);
    return unit_start(u, inv_ii) + unit_lat(u, inv_ii);
  endfunction

  // Every step writes its results alpha cycles after issue
  function automatic int alpha_of(int inv_ii);
    return unit_done(U_ADD_B, inv_ii);
  endfunction

  // Step program limits
  localparam int NFETCH = 8;
  localparam int NWRITE = 6;
  localparam int NBANK = 5;
  localparam int STEP_W = 4;
  localparam int BANK_W = 3;
  localparam int GSLOT_W = 5;
  localparam int IRING_DEPTH = 64;
  localparam int RSLOT_W = 6;

  // Granule control, carried down the datapath beside its operands
  typedef struct packed {
    logic valid;
    logic [STEP_W-1:0] step;
    logic [GSLOT_W-1:0] gidx;
    logic [RSLOT_W-1:0] in_slot;
    logic [RSLOT_W-1:0] out_slot;
    logic step_last;
  } dn_ctrl_t;

  // Upper-triangle block number of block (r, c), r <= c, for PB block rows
  function automatic int upper_index(int pb, int r, int c);
    return r * pb - (r * (r - 1)) / 2 + (c - r);
  endfunction

  // Feedback banks, one per intermediate matrix
  localparam int BANK_C1 = 0;
  localparam int BANK_C2 = 1;
  localparam int BANK_C4 = 2;
  localparam int BANK_C5 = 3;
  localparam int BANK_C6 = 4;

  // Lanes present in each bank, where Hermitian matrices keep the upper blocks only
  localparam logic [NBANK-1:0][3:0] BANK_LANES = {4'b1111, 4'b1011, 4'b1011, 4'b1111, 4'b1011};

  typedef enum logic [1:0] {
    FETCH_NONE = 2'd0,
    FETCH_RING = 2'd1,
    FETCH_BANK = 2'd2
  } dn_fetch_kind_e;

  // Operand fetched at issue, a ring block or a bank lane, indexed {row, column}
  typedef struct packed {
    dn_fetch_kind_e kind;
    logic [BANK_W-1:0] bank;
    logic [3:0] blk;
  } dn_fetch_t;

  typedef enum logic [1:0] {
    SRC_NONE  = 2'd0,
    SRC_FETCH = 2'd1,
    SRC_UNIT  = 2'd2
  } dn_src_kind_e;

  // Operand source, a fetch slot or the delay-matched result of an earlier unit
  typedef struct packed {
    dn_src_kind_e kind;
    logic [2:0]   idx;
  } dn_src_t;

  // MUL2 operand ops, bit 0 conjugate transpose and bit 1 negate
  localparam logic [1:0] OP_ID = 2'b00;
  localparam logic [1:0] OP_CT = 2'b01;
  localparam logic [1:0] OP_NEG = 2'b10;

  // ADD2 operand signs, bit 0 used and bit 1 negate
  localparam logic [1:0] SG_OFF = 2'b00;
  localparam logic [1:0] SG_POS = 2'b01;
  localparam logic [1:0] SG_NEG = 2'b11;

  typedef enum logic [1:0] {
    DEST_NONE = 2'd0,
    DEST_BANK = 2'd1,
    DEST_OUT  = 2'd2
  } dn_dest_kind_e;

  // Result write at ALPHA, from a unit to a bank lane or an output ring block
  typedef struct packed {
    dn_dest_kind_e kind;
    logic [2:0] unit;
    logic [BANK_W-1:0] bank;
    logic [3:0] blk;
  } dn_write_t;

  typedef struct packed {
    logic last;
    dn_fetch_t [NFETCH-1:0] fetch;
    dn_src_t [NUNIT-1:0][2:0] src;
    logic [NUNIT-1:0][2:0][1:0] op;
    dn_write_t [NWRITE-1:0] write;
  } dn_step_t;

  // Step numbers of each program
  localparam logic [STEP_W-1:0] STEP_P2 = 4'd0;
  localparam logic [STEP_W-1:0] STEP_P4 = 4'd1;
  localparam logic [STEP_W-1:0] STEP_P8 = 4'd2;

  function automatic logic [STEP_W-1:0] first_step(logic [1:0] psize);
    case (psize)
      PSIZE_4: return STEP_P4;
      PSIZE_8: return STEP_P8;
      default: return STEP_P2;
    endcase
  endfunction

  // Table helpers take small integer constants and keep only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dn_fetch_t fring(int row, int col);
    return '{kind: FETCH_RING, bank: '0, blk: 4'((row << 2) | col)};
  endfunction

  function automatic dn_fetch_t fbank(int bank, int row, int col);
    return '{kind: FETCH_BANK, bank: BANK_W'(bank), blk: 4'((row << 2) | col)};
  endfunction

  function automatic dn_src_t sfetch(int k);
    return '{kind: SRC_FETCH, idx: 3'(k)};
  endfunction

  function automatic dn_src_t sunit(int u);
    return '{kind: SRC_UNIT, idx: 3'(u)};
  endfunction

  function automatic dn_write_t wbank(int u, int bank, int row, int col);
    return '{kind: DEST_BANK, unit: 3'(u), bank: BANK_W'(bank), blk: 4'((row << 2) | col)};
  endfunction

  function automatic dn_write_t wout(int u, int row, int col);
    return '{kind: DEST_OUT, unit: 3'(u), bank: '0, blk: 4'((row << 2) | col)};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Unit routes shared by the step programs. A route sets the source and op of
  // every unit slot, and an operand it leaves unset stays off.
  typedef struct packed {
    dn_src_t [NUNIT-1:0][2:0]   src;
    logic [NUNIT-1:0][2:0][1:0] op;
  } dn_route_t;

  // Inverse of a Hermitian 4x4 from w11, w12 and w22 in fetch slots 0 to 2. ADD_B
  // gives the upper left block, MUL_C the upper right and INV_B the lower right.
  function automatic dn_route_t chain_route();
    dn_route_t r;
    r = '0;
    r.src[U_INV_A][0] = sfetch(0);
    r.src[U_MUL_A][0] = sfetch(1);
    r.src[U_MUL_A][1] = sunit(U_INV_A);
    r.op[U_MUL_A][0] = OP_CT;
    r.op[U_MUL_A][1] = OP_ID;
    r.src[U_MUL_B][0] = sunit(U_MUL_A);
    r.src[U_MUL_B][1] = sfetch(1);
    r.op[U_MUL_B][0] = OP_ID;
    r.op[U_MUL_B][1] = OP_ID;
    r.src[U_ADD_A][0] = sfetch(2);
    r.src[U_ADD_A][1] = sunit(U_MUL_B);
    r.op[U_ADD_A][0] = SG_POS;
    r.op[U_ADD_A][1] = SG_NEG;
    r.src[U_INV_B][0] = sunit(U_ADD_A);
    r.src[U_MUL_C][0] = sunit(U_MUL_A);
    r.src[U_MUL_C][1] = sunit(U_INV_B);
    r.op[U_MUL_C][0] = OP_CT;
    r.op[U_MUL_C][1] = OP_NEG;
    r.src[U_MUL_D][0] = sunit(U_MUL_C);
    r.src[U_MUL_D][1] = sunit(U_MUL_A);
    r.op[U_MUL_D][0] = OP_ID;
    r.op[U_MUL_D][1] = OP_ID;
    r.src[U_ADD_B][0] = sunit(U_INV_A);
    r.src[U_ADD_B][1] = sunit(U_MUL_D);
    r.op[U_ADD_B][0] = SG_POS;
    r.op[U_ADD_B][1] = SG_NEG;
    return r;
  endfunction

  // One block row of X^H C for a Hermitian C, with the X column in fetch slots 0
  // and 1 and the upper blocks of C in 2 to 4. Both sums take the given sign.
  function automatic dn_route_t hermitian_row_route(logic [1:0] sign);
    dn_route_t r;
    r = '0;
    r.src[U_MUL_A][0] = sfetch(0);
    r.src[U_MUL_A][1] = sfetch(2);
    r.op[U_MUL_A][0] = OP_CT;
    r.op[U_MUL_A][1] = OP_ID;
    r.src[U_MUL_B][0] = sfetch(1);
    r.src[U_MUL_B][1] = sfetch(3);
    r.op[U_MUL_B][0] = OP_CT;
    r.op[U_MUL_B][1] = OP_CT;
    r.src[U_MUL_C][0] = sfetch(0);
    r.src[U_MUL_C][1] = sfetch(3);
    r.op[U_MUL_C][0] = OP_CT;
    r.op[U_MUL_C][1] = OP_ID;
    r.src[U_MUL_D][0] = sfetch(1);
    r.src[U_MUL_D][1] = sfetch(4);
    r.op[U_MUL_D][0] = OP_CT;
    r.op[U_MUL_D][1] = OP_ID;
    r.src[U_ADD_A][0] = sunit(U_MUL_A);
    r.src[U_ADD_A][1] = sunit(U_MUL_B);
    r.op[U_ADD_A][0] = sign;
    r.op[U_ADD_A][1] = sign;
    r.src[U_ADD_B][0] = sunit(U_MUL_C);
    r.src[U_ADD_B][1] = sunit(U_MUL_D);
    r.op[U_ADD_B][0] = sign;
    r.op[U_ADD_B][1] = sign;
    return r;
  endfunction

  // W - X Y over the first one or two blocks of a block row, with the X row in
  // fetch slots 0 and 1, then each Y column in two slots, then each W block
  function automatic dn_route_t update_route(int blocks);
    dn_route_t r;
    r = '0;
    r.src[U_MUL_A][0] = sfetch(0);
    r.src[U_MUL_A][1] = sfetch(2);
    r.op[U_MUL_A][0] = OP_ID;
    r.op[U_MUL_A][1] = OP_ID;
    r.src[U_MUL_B][0] = sfetch(1);
    r.src[U_MUL_B][1] = sfetch(3);
    r.op[U_MUL_B][0] = OP_ID;
    r.op[U_MUL_B][1] = OP_ID;
    r.src[U_ADD_A][0] = sunit(U_MUL_A);
    r.src[U_ADD_A][1] = sunit(U_MUL_B);
    r.src[U_ADD_A][2] = sfetch(2 + 2 * blocks);
    r.op[U_ADD_A][0] = SG_NEG;
    r.op[U_ADD_A][1] = SG_NEG;
    r.op[U_ADD_A][2] = SG_POS;
    if (blocks > 1) begin
      r.src[U_MUL_C][0] = sfetch(0);
      r.src[U_MUL_C][1] = sfetch(4);
      r.op[U_MUL_C][0]  = OP_ID;
      r.op[U_MUL_C][1]  = OP_ID;
      r.src[U_MUL_D][0] = sfetch(1);
      r.src[U_MUL_D][1] = sfetch(5);
      r.op[U_MUL_D][0]  = OP_ID;
      r.op[U_MUL_D][1]  = OP_ID;
      r.src[U_ADD_B][0] = sunit(U_MUL_C);
      r.src[U_ADD_B][1] = sunit(U_MUL_D);
      r.src[U_ADD_B][2] = sfetch(7);
      r.op[U_ADD_B][0]  = SG_NEG;
      r.op[U_ADD_B][1]  = SG_NEG;
      r.op[U_ADD_B][2]  = SG_POS;
    end
    return r;
  endfunction

  // Constant step-program table. Each step sets its fetches, its unit route and its
  // writes. The route is copied into the entry once at the end, because the
  // elaboration of Verilator 5.052 gets helpers that take and return the whole
  // entry wrong, and it cannot assign to a concatenation of entry fields.
  function automatic dn_step_t step_entry(logic [STEP_W-1:0] step);
    dn_step_t  s;
    dn_route_t route;
    s = '0;
    route = '0;
    case (step)

      // P = 2: direct 2x2 inverse
      4'd0: begin
        s.last = 1'b1;
        s.fetch[0] = fring(0, 0);
        route.src[U_INV_A][0] = sfetch(0);
        s.write[0] = wout(U_INV_A, 0, 0);
      end

      // P = 4: one pass of the chain
      4'd1: begin
        s.last = 1'b1;
        s.fetch[0] = fring(0, 0);
        s.fetch[1] = fring(0, 1);
        s.fetch[2] = fring(1, 1);
        route = chain_route();
        s.write[0] = wout(U_ADD_B, 0, 0);
        s.write[1] = wout(U_MUL_C, 0, 1);
        s.write[2] = wout(U_INV_B, 1, 1);
      end

      // P = 8, c1 = w11^-1
      4'd2: begin
        s.fetch[0] = fring(0, 0);
        s.fetch[1] = fring(0, 1);
        s.fetch[2] = fring(1, 1);
        route = chain_route();
        s.write[0] = wbank(U_ADD_B, BANK_C1, 0, 0);
        s.write[1] = wbank(U_MUL_C, BANK_C1, 0, 1);
        s.write[2] = wbank(U_INV_B, BANK_C1, 1, 1);
      end

      // P = 8, c2 = w12^H c1, block rows 0 and 1
      4'd3, 4'd4: begin
        int c;
        c = (step == 4'd3) ? 2 : 3;
        s.fetch[0] = fring(0, c);
        s.fetch[1] = fring(1, c);
        s.fetch[2] = fbank(BANK_C1, 0, 0);
        s.fetch[3] = fbank(BANK_C1, 0, 1);
        s.fetch[4] = fbank(BANK_C1, 1, 1);
        route = hermitian_row_route(SG_POS);
        s.write[0] = wbank(U_ADD_A, BANK_C2, c - 2, 0);
        s.write[1] = wbank(U_ADD_B, BANK_C2, c - 2, 1);
      end

      // P = 8, c4 = w22 - c2 w12, blocks (0,0) and (0,1), then (1,1)
      4'd5: begin
        s.fetch[0] = fbank(BANK_C2, 0, 0);
        s.fetch[1] = fbank(BANK_C2, 0, 1);
        s.fetch[2] = fring(0, 2);
        s.fetch[3] = fring(1, 2);
        s.fetch[4] = fring(0, 3);
        s.fetch[5] = fring(1, 3);
        s.fetch[6] = fring(2, 2);
        s.fetch[7] = fring(2, 3);
        route = update_route(2);
        s.write[0] = wbank(U_ADD_A, BANK_C4, 0, 0);
        s.write[1] = wbank(U_ADD_B, BANK_C4, 0, 1);
      end
      4'd6: begin
        s.fetch[0] = fbank(BANK_C2, 1, 0);
        s.fetch[1] = fbank(BANK_C2, 1, 1);
        s.fetch[2] = fring(0, 3);
        s.fetch[3] = fring(1, 3);
        s.fetch[4] = fring(3, 3);
        route = update_route(1);
        s.write[0] = wbank(U_ADD_A, BANK_C4, 1, 1);
      end

      // P = 8, c5 = c4^-1, kept and written to the lower right of the inverse
      4'd7: begin
        s.fetch[0] = fbank(BANK_C4, 0, 0);
        s.fetch[1] = fbank(BANK_C4, 0, 1);
        s.fetch[2] = fbank(BANK_C4, 1, 1);
        route = chain_route();
        s.write[0] = wbank(U_ADD_B, BANK_C5, 0, 0);
        s.write[1] = wbank(U_MUL_C, BANK_C5, 0, 1);
        s.write[2] = wbank(U_INV_B, BANK_C5, 1, 1);
        s.write[3] = wout(U_ADD_B, 2, 2);
        s.write[4] = wout(U_MUL_C, 2, 3);
        s.write[5] = wout(U_INV_B, 3, 3);
      end

      // P = 8, -c6 = -(c2^H c5), block rows 0 and 1, kept and written to the upper right
      4'd8, 4'd9: begin
        int r;
        r = (step == 4'd8) ? 0 : 1;
        s.fetch[0] = fbank(BANK_C2, 0, r);
        s.fetch[1] = fbank(BANK_C2, 1, r);
        s.fetch[2] = fbank(BANK_C5, 0, 0);
        s.fetch[3] = fbank(BANK_C5, 0, 1);
        s.fetch[4] = fbank(BANK_C5, 1, 1);
        route = hermitian_row_route(SG_NEG);
        s.write[0] = wbank(U_ADD_A, BANK_C6, r, 0);
        s.write[1] = wbank(U_ADD_B, BANK_C6, r, 1);
        s.write[2] = wout(U_ADD_A, r, 2);
        s.write[3] = wout(U_ADD_B, r, 3);
      end

      // P = 8, c8 = c1 - (-c6) c2, blocks (0,0) and (0,1), then (1,1)
      4'd10: begin
        s.fetch[0] = fbank(BANK_C6, 0, 0);
        s.fetch[1] = fbank(BANK_C6, 0, 1);
        s.fetch[2] = fbank(BANK_C2, 0, 0);
        s.fetch[3] = fbank(BANK_C2, 1, 0);
        s.fetch[4] = fbank(BANK_C2, 0, 1);
        s.fetch[5] = fbank(BANK_C2, 1, 1);
        s.fetch[6] = fbank(BANK_C1, 0, 0);
        s.fetch[7] = fbank(BANK_C1, 0, 1);
        route = update_route(2);
        s.write[0] = wout(U_ADD_A, 0, 0);
        s.write[1] = wout(U_ADD_B, 0, 1);
      end
      4'd11: begin
        s.last = 1'b1;
        s.fetch[0] = fbank(BANK_C6, 1, 0);
        s.fetch[1] = fbank(BANK_C6, 1, 1);
        s.fetch[2] = fbank(BANK_C2, 0, 1);
        s.fetch[3] = fbank(BANK_C2, 1, 1);
        s.fetch[4] = fbank(BANK_C1, 1, 1);
        route = update_route(1);
        s.write[0] = wout(U_ADD_A, 1, 1);
      end

      default: ;
    endcase
    s.src = route.src;
    s.op  = route.op;
    return s;
  endfunction

  // Each view reads one field of the step entry
  /* verilator lint_off UNUSEDSIGNAL */

  // Per-field views of the table, built at elaboration and indexed by step
  localparam int NSTEP = 2 ** STEP_W;

  function automatic logic [NSTEP-1:0] last_rom();
    logic [NSTEP-1:0] rom;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry  = step_entry(STEP_W'(s));
      rom[s] = entry.last;
    end
    return rom;
  endfunction

  function automatic dn_fetch_t [NSTEP-1:0] fetch_rom(int k);
    dn_fetch_t [NSTEP-1:0] rom;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry  = step_entry(STEP_W'(s));
      rom[s] = entry.fetch[k];
    end
    return rom;
  endfunction

  function automatic dn_src_t [NSTEP-1:0] src_rom(int u, int p);
    dn_src_t [NSTEP-1:0] rom;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry  = step_entry(STEP_W'(s));
      rom[s] = entry.src[u][p];
    end
    return rom;
  endfunction

  function automatic logic [NSTEP-1:0][1:0] op_rom(int u, int p);
    logic [NSTEP-1:0][1:0] rom;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry  = step_entry(STEP_W'(s));
      rom[s] = entry.op[u][p];
    end
    return rom;
  endfunction

  function automatic dn_write_t [NSTEP-1:0] write_rom(int w);
    dn_write_t [NSTEP-1:0] rom;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry  = step_entry(STEP_W'(s));
      rom[s] = entry.write[w];
    end
    return rom;
  endfunction

  function automatic logic [NSTEP-1:0][NBANK-1:0] bank_read_rom();
    logic [NSTEP-1:0][NBANK-1:0] rom;
    rom = '0;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry = step_entry(STEP_W'(s));
      for (int k = 0; k < NFETCH; k++) begin
        dn_fetch_kind_e kind;
        logic [BANK_W-1:0] bank;
        kind = entry.fetch[k].kind;
        bank = entry.fetch[k].bank;
        if (kind == FETCH_BANK && int'(bank) < NBANK) begin
          rom[s][bank] = 1'b1;
        end
      end
    end
    return rom;
  endfunction

  function automatic dn_write_t [NWRITE-1:0][NSTEP-1:0] write_table();
    dn_write_t [NWRITE-1:0][NSTEP-1:0] tab;
    for (int w = 0; w < NWRITE; w++) begin
      tab[w] = write_rom(w);
    end
    return tab;
  endfunction

  // Write slots that feed each bank lane, by step
  function automatic logic [NSTEP-1:0][NBANK-1:0][3:0][NWRITE-1:0] bank_pick_rom();
    logic [NSTEP-1:0][NBANK-1:0][3:0][NWRITE-1:0] rom;
    rom = '0;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      entry = step_entry(STEP_W'(s));
      for (int w = 0; w < NWRITE; w++) begin
        dn_write_t wr;
        wr = entry.write[w];
        if (wr.kind == DEST_BANK) begin
          rom[s][wr.bank][{wr.blk[2], wr.blk[0]}][w] = 1'b1;
        end
      end
    end
    return rom;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [NSTEP-1:0] STEP_LAST = last_rom();
  localparam logic [NSTEP-1:0][NBANK-1:0] STEP_BANK_RD = bank_read_rom();
  localparam dn_write_t [NWRITE-1:0][NSTEP-1:0] STEP_WRITE = write_table();
  localparam logic [NSTEP-1:0][NBANK-1:0][3:0][NWRITE-1:0] STEP_BANK_PICK = bank_pick_rom();

endpackage
