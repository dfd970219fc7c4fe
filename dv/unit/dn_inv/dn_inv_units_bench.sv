// INV2, MUL2 and ADD2 against the reference model

`include "../dn_model_dpi.svh"

module dn_inv_units_bench #(
    parameter int INV_II = 1
) (
    output int passed,
    output int failed,
    output bit done
);
  import dn_pkg::*;
  import dn_inv_pkg::*;

  localparam int NRAND = 4000;
  localparam string NAME = $sformatf("dn_inv_units II=%0d", INV_II);
  localparam int WATCHDOG = 400000 * ((INV_II + 31) / 32);
  localparam int FS = 2 ** 23 - 1;

  typedef struct {
    dn_blk_t x;
    dn_blk_t y;
    dn_blk_t w;
    logic [1:0] op[3];
    logic [FLOOR_W-1:0] floor_reg;
    string name;
  } vec_t;

  typedef struct {
    dn_blk_t blk;
    logic flag;
    int raw_exp;
    int due;
    string name;
  } expect_t;

  logic clk;
  logic rst_n;
  int cycle;
  int out_of_range;
  int floor_checked;
  int floor_exp[$];
  int late;

  vec_t inv_vec[$];
  vec_t mul_vec[$];
  vec_t add_vec[$];
  expect_t inv_exp[$];
  expect_t mul_exp[$];
  expect_t add_exp[$];

  logic inv_in_valid;
  dn_blk_t inv_in_blk;
  logic [FLOOR_W-1:0] inv_in_floor;
  logic inv_out_valid;
  dn_blk_t inv_out_blk;
  logic inv_out_flag;

  logic mul_in_valid;
  dn_blk_t mul_in_x;
  dn_blk_t mul_in_y;
  logic [1:0] mul_in_opx;
  logic [1:0] mul_in_opy;
  logic mul_out_valid;
  dn_blk_t mul_out_blk;

  logic add_in_valid;
  dn_blk_t add_in_x;
  dn_blk_t add_in_y;
  dn_blk_t add_in_w;
  logic [1:0] add_in_sx;
  logic [1:0] add_in_sy;
  logic [1:0] add_in_sw;
  logic add_out_valid;
  dn_blk_t add_out_blk;

  always #1 clk = ~clk;

  dn_inv2 #(
      .INV_II(INV_II)
  ) u_inv2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inv_in_valid),
      .in_blk   (inv_in_blk),
      .in_floor (inv_in_floor),
      .out_valid(inv_out_valid),
      .out_blk  (inv_out_blk),
      .out_flag (inv_out_flag)
  );

  dn_mul2 #(
      .INV_II(INV_II)
  ) u_mul2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .in_x     (mul_in_x),
      .in_opx   (mul_in_opx),
      .in_y     (mul_in_y),
      .in_opy   (mul_in_opy),
      .out_valid(mul_out_valid),
      .out_blk  (mul_out_blk)
  );

  dn_add2 #(
      .INV_II(INV_II)
  ) u_add2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .in_x     (add_in_x),
      .in_sx    (add_in_sx),
      .in_y     (add_in_y),
      .in_sy    (add_in_sy),
      .in_w     (add_in_w),
      .in_sw    (add_in_sw),
      .out_valid(add_out_valid),
      .out_blk  (add_out_blk)
  );

  // Stimulus helpers take model integers and keep the low bits that the formats hold
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int mant(int bits);
    int m;
    if (bits <= 0) begin
      return 0;
    end
    m = int'($urandom & ((32'd1 << bits) - 1));
    if (m > FS) begin
      m = FS;
    end
    return ($urandom % 2 == 1) ? -m : m;
  endfunction

  function automatic int rand_bits();
    return ($urandom % 4 == 0) ? int'($urandom % 24) : 24;
  endfunction

  function automatic logic [ENT_W-1:0] cplx(int re, int im);
    return {MANT_W'(im), MANT_W'(re)};
  endfunction

  function automatic dn_blk_t rand_blk(int e);
    dn_blk_t b;
    int bits;
    bits = rand_bits();
    for (int i = 0; i < 4; i++) begin
      b.ent[i] = cplx(mant(bits), mant(bits));
    end
    b.exp = BEXP_W'(e);
    return b;
  endfunction

  function automatic dn_blk_t const_blk(int v00, int v01r, int v01i, int v11, int e);
    dn_blk_t b;
    b.ent[0] = cplx(v00, 0);
    b.ent[1] = cplx(v01r, v01i);
    b.ent[2] = cplx(v01r, -v01i);
    b.ent[3] = cplx(v11, 0);
    b.exp = BEXP_W'(e);
    return b;
  endfunction

  function automatic int rand_exp();
    case ($urandom % 8)
      0: return int'($urandom % 1023) - 511;
      1: return ($urandom % 2 == 1) ? 511 : -511;
      default: return int'($urandom % 61) - 30;
    endcase
  endfunction

  function automatic logic [FLOOR_W-1:0] rand_floor();
    int bits;
    logic [FLOOR_W-1:0] f;
    bits = 1 + int'($urandom % 23);
    f = FLOOR_W'($urandom & ((32'd1 << bits) - 1));
    return (f == '0) ? FLOOR_W'(1) : f;
  endfunction

  function automatic int re_of(logic [ENT_W-1:0] e);
    return int'($signed(e[MANT_W-1:0]));
  endfunction

  function automatic int im_of(logic [ENT_W-1:0] e);
    return int'($signed(e[ENT_W-1:MANT_W]));
  endfunction

  function automatic void to_array(dn_blk_t b, output int a[8]);
    for (int i = 0; i < 4; i++) begin
      a[2*i]   = re_of(b.ent[i]);
      a[2*i+1] = im_of(b.ent[i]);
    end
  endfunction

  function automatic dn_blk_t from_array(int a[8], int e);
    dn_blk_t b;
    for (int i = 0; i < 4; i++) begin
      b.ent[i] = cplx(a[2*i], a[2*i+1]);
    end
    b.exp = BEXP_W'(e);
    return b;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Floor mantissa max(1, min(rhaz(F, E), 2^23 - 1)), written from the formula
  function automatic int spec_floor(logic [FLOOR_W-1:0] f, int e);
    longint m;
    if (e <= 0) begin
      m = (-e >= 30) ? ((f != '0) ? longint'(FS) + 1 : 0) : longint'(f) << (-e);
    end else begin
      m = (e >= 40) ? 0 : (longint'(f) + (longint'(1) << (e - 1))) >> e;
    end
    if (m > longint'(FS)) begin
      m = longint'(FS);
    end
    return (m < 1) ? 1 : int'(m);
  endfunction

  function automatic int sign_of(logic [1:0] s);
    return !s[0] ? 0 : (s[1] ? -1 : 1);
  endfunction

  function automatic void add_inv(dn_blk_t b, logic [FLOOR_W-1:0] f, string name);
    vec_t v;
    v.x = b;
    v.floor_reg = f;
    v.name = name;
    inv_vec.push_back(v);
  endfunction

  function automatic void add_mul(dn_blk_t x, logic [1:0] opx, dn_blk_t y, logic [1:0] opy,
                                  string name);
    vec_t v;
    v.x = x;
    v.y = y;
    v.op[0] = opx;
    v.op[1] = opy;
    v.name = name;
    mul_vec.push_back(v);
  endfunction

  function automatic void add_add(dn_blk_t x, logic [1:0] sx, dn_blk_t y, logic [1:0] sy,
                                  dn_blk_t w, logic [1:0] sw, string name);
    vec_t v;
    v.x = x;
    v.y = y;
    v.w = w;
    v.op[0] = sx;
    v.op[1] = sy;
    v.op[2] = sw;
    v.name = name;
    add_vec.push_back(v);
  endfunction

  function automatic logic [1:0] sign_code(int k);
    case (k % 3)
      0: return SG_OFF;
      1: return SG_POS;
      default: return SG_NEG;
    endcase
  endfunction

  // Build the vector lists
  task automatic build_vectors();
    logic [FLOOR_W-1:0] f;

    // INV2 edge inputs
    f = FLOOR_RESET;
    add_inv(const_blk(0, 0, 0, 0, 0), f, "inv2 zero block");
    add_inv(const_blk(FS, 0, 0, FS, 0), f, "inv2 full-scale identity");
    add_inv(const_blk(FS, FS, 0, FS, 0), f, "inv2 singular full scale");
    add_inv(const_blk(FS, -FS, FS, FS, 0), f, "inv2 negative determinant full scale");
    add_inv(const_blk(-FS, FS, -FS, -FS, 0), f, "inv2 negative pivots");
    add_inv(const_blk(1000, 2000, 0, 1000, 0), f, "inv2 negative determinant");
    add_inv(const_blk(-5, 3, -4, 1 << 22, 0), f, "inv2 rounded negative Schur pivot");
    add_inv(const_blk(1 << 22, 0, 0, 1 << 22, 0), f, "inv2 padded identity");
    add_inv(const_blk(FS, 0, 0, 1, 0), FLOOR_W'(FS), "inv2 floor at full scale");
    add_inv(const_blk(4096, 4095, 0, 4096, 0), FLOOR_W'(1), "inv2 near-singular small floor");
    add_inv(const_blk(123456, -777, 888, 654321, -512), f, "inv2 exponent -512");
    add_inv(const_blk(123456, -777, 888, 654321, -24), f, "inv2 exponent -24");
    add_inv(const_blk(123456, -777, 888, 654321, 22), f, "inv2 exponent 22");
    add_inv(const_blk(123456, -777, 888, 654321, 25), f, "inv2 exponent 25, floor rounds away");
    add_inv(const_blk(0, 0, 0, 0, 30), f, "inv2 zero block, floor rounds away");
    add_inv(const_blk(5, 5, 0, 5, 40), f, "inv2 zero determinant, floor rounds away");
    add_inv(const_blk(FS, 0, 0, FS, 200), f, "inv2 exponent 200");
    add_inv(const_blk(FS, 0, 0, FS, -400), f, "inv2 exponent -400");
    for (int e = -30; e <= 30; e++) begin
      add_inv(const_blk(3 << 20, 1 << 21, -(1 << 20), 5 << 19, e), f, "inv2 exponent sweep");
    end

    // Every input exponent, with floors of one bit, the reset value, full scale and random
    for (int e = -512; e <= 511; e++) begin
      logic [FLOOR_W-1:0] fe;
      case (e & 3)
        0: fe = FLOOR_W'(1);
        1: fe = FLOOR_RESET;
        2: fe = FLOOR_W'(FS);
        default: fe = rand_floor();
      endcase
      add_inv(const_blk(1 << 22, 1 << 20, 1 << 19, 3 << 20, e), fe, "inv2 every exponent");
      add_inv(const_blk(0, 0, 0, 0, e), fe, "inv2 zero block, every exponent");
    end

    // INV2 random, with junk in the fields it must ignore
    for (int n = 0; n < NRAND; n++) begin
      dn_blk_t b;
      int bits;
      bits = rand_bits();
      b = rand_blk(0);
      if ($urandom % 4 != 0) begin
        b.ent[0][MANT_W-1:0] = MANT_W'((mant(bits) & FS));
        b.ent[3][MANT_W-1:0] = MANT_W'((mant(bits) & FS));
      end
      b.exp = BEXP_W'(($urandom % 4 == 0) ? rand_exp() : 0);
      add_inv(b, ($urandom % 2 == 0) ? rand_floor() : FLOOR_RESET, "inv2 random");
    end

    // MUL2 edge inputs, every op pair
    for (int opx = 0; opx < 4; opx++) begin
      for (int opy = 0; opy < 4; opy++) begin
        dn_blk_t full;
        full.ent = {cplx(FS, -FS), cplx(-FS, FS), cplx(FS, FS), cplx(-FS, -FS)};
        full.exp = 0;
        add_mul(full, 2'(opx), full, 2'(opy), "mul2 full scale");
        add_mul(rand_blk(3), 2'(opx), rand_blk(-7), 2'(opy), "mul2 op pair");
        add_mul(const_blk(0, 0, 0, 0, -512), 2'(opx), rand_blk(0), 2'(opy), "mul2 zero operand");
      end
    end
    add_mul(rand_blk(511), OP_ID, rand_blk(511), OP_ID, "mul2 exponent overflow");
    add_mul(rand_blk(300), OP_CT, rand_blk(250), OP_NEG, "mul2 exponent overflow");
    add_mul(rand_blk(-511), OP_ID, rand_blk(-511), OP_ID, "mul2 exponent underflow");
    add_mul(rand_blk(-300), OP_ID, rand_blk(-230), OP_CT, "mul2 exponent near underflow");
    add_mul(rand_blk(-511), OP_ID, rand_blk(511), OP_ID, "mul2 exponent extremes");
    for (int n = 0; n < NRAND; n++) begin
      add_mul(rand_blk(rand_exp()), 2'($urandom), rand_blk(rand_exp()), 2'($urandom),
              "mul2 random");
    end

    // ADD2 edge inputs, every sign triple
    for (int k = 0; k < 27; k++) begin
      dn_blk_t x;
      x = rand_blk(0);
      add_add(rand_blk(2), sign_code(k), rand_blk(-3), sign_code(k / 3), rand_blk(0), sign_code(
              k / 9), "add2 sign triple");
      add_add(x, sign_code(k), x, sign_code(k / 3), const_blk(0, 0, 0, 0, -512), sign_code(k / 9),
              "add2 cancellation");
    end
    add_add(rand_blk(0), SG_POS, rand_blk(-60), SG_NEG, rand_blk(-48), SG_POS,
            "add2 wide exponent gap");
    add_add(rand_blk(10), SG_POS, rand_blk(-37), SG_NEG, rand_blk(-38), SG_POS,
            "add2 exponent gap 47 48");
    add_add(rand_blk(511), SG_POS, rand_blk(511), SG_POS, rand_blk(511), SG_POS,
            "add2 exponent overflow");
    add_add(rand_blk(-511), SG_POS, rand_blk(-511), SG_NEG, rand_blk(-512), SG_OFF,
            "add2 exponent underflow");
    add_add(const_blk(0, 0, 0, 0, 400), SG_POS, rand_blk(-20), SG_POS, rand_blk(-21), SG_NEG,
            "add2 zero operand with large exponent");
    for (int n = 0; n < NRAND; n++) begin
      int e;
      e = rand_exp();
      add_add(rand_blk(e + int'($urandom % 9) - 4), sign_code(int'($urandom)), rand_blk(
              e + int'($urandom % 30) - 15), sign_code(int'($urandom)), rand_blk(
              ($urandom % 8 == 0) ? rand_exp() : e), sign_code(int'($urandom)), "add2 random");
    end
  endtask

  // Expected values from the reference model
  function automatic expect_t expect_inv(vec_t v, output logic in_range);
    expect_t x;
    int oa, obr, obi, od, eo, flag;
    dn_c_inv2(re_of(v.x.ent[0]), re_of(v.x.ent[1]), im_of(v.x.ent[1]), re_of(v.x.ent[3]),
              int'(v.x.exp), 32'(v.floor_reg), oa, obr, obi, od, eo, flag);
    x.blk.ent[0] = cplx(oa, 0);
    x.blk.ent[1] = cplx(obr, obi);
    x.blk.ent[2] = cplx(obr, -obi);
    x.blk.ent[3] = cplx(od, 0);
    x.blk.exp = BEXP_W'(eo);
    x.raw_exp = eo;
    x.flag = (flag != 0);
    x.name = v.name;
    in_range = (eo >= -512 && eo <= 511);
    return x;
  endfunction

  function automatic expect_t expect_mul(vec_t v, int due);
    expect_t x;
    int a[8], b[8], z[8], ze;
    to_array(v.x, a);
    to_array(v.y, b);
    dn_c_mul2(a, int'(v.x.exp), int'(v.op[0]), b, int'(v.y.exp), int'(v.op[1]), z, ze);
    x.blk  = from_array(z, ze);
    x.flag = 1'b0;
    x.due  = due;
    x.name = v.name;
    return x;
  endfunction

  function automatic expect_t expect_add(vec_t v, int due);
    expect_t x;
    int a[8], b[8], c[8], z[8], ze;
    to_array(v.x, a);
    to_array(v.y, b);
    to_array(v.w, c);
    dn_c_add2(a, int'(v.x.exp), sign_of(v.op[0]), b, int'(v.y.exp), sign_of(v.op[1]), c,
              int'(v.w.exp), sign_of(v.op[2]), z, ze);
    x.blk  = from_array(z, ze);
    x.flag = 1'b0;
    x.due  = due;
    x.name = v.name;
    return x;
  endfunction

  // Every result must come exactly the unit latency after its input
  function automatic void check(string unit, expect_t x, dn_blk_t got, logic got_flag);
    if (cycle != x.due) begin
      late++;
      if (late <= 20) begin
        $display("FAIL %s %s (%s): result in cycle %0d, expected in cycle %0d", NAME, unit, x.name,
                 cycle, x.due);
      end
    end
    if (got === x.blk && got_flag === x.flag && cycle == x.due) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s %s (%s): got exp %0d ent %h flag %b, expected exp %0d ent %h flag %b", NAME, unit,
                 x.name, got.exp, got.ent, got_flag, x.blk.exp, x.blk.ent, x.flag);
      end
    end
  endfunction

  // Drive one vector per cycle into each unit
  initial begin
    int n_inv, n_mul, n_add;
    clk = 1'b0;
    rst_n = 1'b0;
    done = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    out_of_range = 0;
    late = 0;
    floor_checked = 0;
    void'($urandom(32'd20260611));
    build_vectors();
    n_inv = inv_vec.size();
    n_mul = mul_vec.size();
    n_add = add_vec.size();
    $display("%s: %0d INV2, %0d MUL2, %0d ADD2 vectors", NAME, n_inv, n_mul, n_add);
    $display("%s: latencies INV2 %0d, MUL2 %0d, ADD2 %0d", NAME, inv2_lat(INV_II),
             mul2_lat(INV_II), add2_lat(INV_II));
    inv_in_valid = 1'b0;
    mul_in_valid = 1'b0;
    add_in_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < n_inv || i < n_mul || i < n_add; i++) begin
      @(posedge clk);
      inv_in_valid <= (i < n_inv);
      if (i < n_inv) begin
        logic in_range;
        expect_t x;
        inv_in_blk   <= inv_vec[i].x;
        inv_in_floor <= inv_vec[i].floor_reg;
        x = expect_inv(inv_vec[i], in_range);
        if (!in_range) begin
          out_of_range++;
        end
        x.due = cycle + inv2_lat(INV_II) + 1;
        inv_exp.push_back(x);
        floor_exp.push_back(spec_floor(inv_vec[i].floor_reg, int'(inv_vec[i].x.exp)));
      end
      mul_in_valid <= (i < n_mul);
      if (i < n_mul) begin
        mul_in_x   <= mul_vec[i].x;
        mul_in_y   <= mul_vec[i].y;
        mul_in_opx <= mul_vec[i].op[0];
        mul_in_opy <= mul_vec[i].op[1];
        mul_exp.push_back(expect_mul(mul_vec[i], cycle + mul2_lat(INV_II) + 1));
      end
      add_in_valid <= (i < n_add);
      if (i < n_add) begin
        add_in_x  <= add_vec[i].x;
        add_in_y  <= add_vec[i].y;
        add_in_w  <= add_vec[i].w;
        add_in_sx <= add_vec[i].op[0];
        add_in_sy <= add_vec[i].op[1];
        add_in_sw <= add_vec[i].op[2];
        add_exp.push_back(expect_add(add_vec[i], cycle + add2_lat(INV_II) + 1));
      end
      if (i % 1000 == 0) begin
        $display("%s: issued %0d, %0d passed, %0d failed so far", NAME, i, passed, failed);
      end

      // Keep each unit's input spacing, with junk on the data while valid is low
      if (INV_II > 1) begin
        int idle;
        idle = INV_II - 1 + (($urandom % 8 == 0) ? int'($urandom % 3) : 0);
        repeat (idle) begin
          @(posedge clk);
          inv_in_valid <= 1'b0;
          mul_in_valid <= 1'b0;
          add_in_valid <= 1'b0;
          inv_in_blk   <= rand_blk(rand_exp());
          inv_in_floor <= rand_floor();
          mul_in_x     <= rand_blk(rand_exp());
          mul_in_y     <= rand_blk(rand_exp());
          mul_in_opx   <= 2'($urandom);
          add_in_x     <= rand_blk(rand_exp());
          add_in_w     <= rand_blk(rand_exp());
          add_in_sy    <= 2'($urandom);
        end
      end
    end
    @(posedge clk);
    inv_in_valid <= 1'b0;
    mul_in_valid <= 1'b0;
    add_in_valid <= 1'b0;
    repeat (inv2_lat(INV_II) + add2_lat(INV_II) + 4) @(posedge clk);
    if (inv_exp.size() != 0 || mul_exp.size() != 0 || add_exp.size() != 0) begin
      failed++;
      $display("FAIL %s: results missing, INV2 %0d, MUL2 %0d, ADD2 %0d", NAME, inv_exp.size(),
               mul_exp.size(), add_exp.size());
    end
    $display("%s: %0d floor mantissas checked, %0d model exponents outside [-512, 511]", NAME,
             floor_checked, out_of_range);
    if (floor_exp.size() != 0 || floor_checked != n_inv) begin
      failed++;
      $display("FAIL %s: %0d of %0d floor mantissas checked", NAME, floor_checked, n_inv);
    end
    $display("%s: %0d results off their latency", NAME, late);
    $display("%s: %0d passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

  // Compare results in order
  function automatic void take(string unit, ref expect_t queue[$], input dn_blk_t got,
                               input logic got_flag);
    expect_t x;
    if (queue.size() == 0) begin
      failed++;
      $display("FAIL %s: %s result without input", NAME, unit);
      return;
    end
    x = queue.pop_front();
    check(unit, x, got, got_flag);
  endfunction

  // Floor mantissa of INV2 stage 1 against the formula
  function automatic void check_floor(int got);
    int want;
    want = floor_exp.pop_front();
    floor_checked++;
    if (got == want) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s: INV2 floor mantissa %0d, expected %0d", NAME, got, want);
      end
    end
  endfunction

  if (INV_II >= SERIAL_II) begin : g_floor_single
    always @(posedge clk) begin
      if (rst_n && u_inv2.g_single.u_serial.valid1_q) begin
        check_floor(int'(u_inv2.g_single.u_serial.fm1_q));
      end
    end
  end else begin : g_floor_lanes
    always @(posedge clk) begin
      if (rst_n && u_inv2.g_lanes.valid_q[1]) begin
        check_floor(int'(u_inv2.g_lanes.fm1_q));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && inv_out_valid) begin
      take("INV2", inv_exp, inv_out_blk, inv_out_flag);
    end
    if (rst_n && mul_out_valid) begin
      take("MUL2", mul_exp, mul_out_blk, 1'b0);
    end
    if (rst_n && add_out_valid) begin
      take("ADD2", add_exp, add_out_blk, 1'b0);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
    end
  end

endmodule
