// Control plane unit test body

module dn_cfg_test
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int NRB_MAX = 273,
    parameter int EQ_ANT_PER_CYCLE = 16,
    parameter int GRAM_MACS = 32,
    parameter int FILT_MACS = 64,
    parameter int INV_II = 1,
    parameter int WHT_MACS = 256,
    parameter int CINV_MACS = 128
);

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_TABLES = 400;

  import "DPI-C" function int dn_c_regs_value(input string name);

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  int   cyc;

  initial begin
    clk = 1'b0;
    cyc = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d", cyc);
      $fatal(1, "watchdog");
    end
  end

  // Ports
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic sym_strobe;
  logic [SYM_W-1:0] sym_index;
  logic [SLOT_W-1:0] slot_num;
  logic [EPOCH_W-1:0] active_epoch;

  dn_cfg_if cfg_bus ();
  dn_commit_if commit_bus ();
  dn_stat_if stat_bus ();
  dn_abort_if abort_bus ();

  // The output unit is not here, so the test ends each abort itself
  logic abort_done = 1'b0;
  assign abort_bus.done = abort_done;

  // Units under test
  dn_cfg #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .cur_ctx(cfg_bus.cur),
      .cfg_bus(cfg_bus.cfg),
      .commit_bus(commit_bus.cfg),
      .stat_bus(stat_bus.cfg),
      .abort_bus(abort_bus.cfg)
  );

  dn_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .sym_strobe(sym_strobe),
      .sym_index(sym_index),
      .slot_num(slot_num),
      .active_epoch(active_epoch),
      .cfg_bus(cfg_bus.slot),
      .commit_bus(commit_bus.slot),
      .abort_bus(abort_bus.slot)
  );

  dn_seq #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE),
      .GRAM_MACS(GRAM_MACS),
      .FILT_MACS(FILT_MACS),
      .INV_II(INV_II),
      .WHT_MACS(WHT_MACS),
      .CINV_MACS(CINV_MACS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .commit_bus(commit_bus.seq)
  );

  // Counter and interrupt side of the statistics bus
  logic [NCTR-1:0][CTR_W-1:0] ctr_value;
  logic [IRQ_W-1:0] irq_status_value;

  initial begin
    for (int i = 0; i < NCTR; i++) begin
      ctr_value[i] = 32'h5A00_0000 ^ (32'(i) * 32'h0101_0307);
    end
  end

  assign stat_bus.ctr = ctr_value;
  assign stat_bus.irq_status = irq_status_value;

  // Count control plane events
  int ev_locked_count;
  int ev_applied_count;
  int ev_rejected_count;
  int ctr_clear_count;
  int irq_clear_count;
  logic [IRQ_W-1:0] irq_clear_last;
  int apply_count;
  int done_cycle;
  int abort_req_count;
  int abort_req_cycle;
  int abort_start_cycle;

  always @(posedge clk) begin
    if (cyc == 0) begin
      ev_locked_count <= 0;
      ev_applied_count <= 0;
      ev_rejected_count <= 0;
      ctr_clear_count <= 0;
      irq_clear_count <= 0;
      irq_clear_last <= '0;
      apply_count <= 0;
      done_cycle <= -1;
      abort_req_count <= 0;
      abort_req_cycle <= -1;
      abort_start_cycle <= -1;
    end else if (rst_n) begin
      if (abort_bus.req) begin
        abort_req_count <= abort_req_count + 1;
        abort_req_cycle <= cyc;
      end
      if (abort_bus.start) begin
        abort_start_cycle <= cyc;
      end
      ev_locked_count   <= ev_locked_count + int'(stat_bus.ev_shadow_locked);
      ev_applied_count  <= ev_applied_count + int'(stat_bus.ev_commit_applied);
      ev_rejected_count <= ev_rejected_count + int'(stat_bus.ev_commit_rejected);
      ctr_clear_count   <= ctr_clear_count + int'(stat_bus.ctr_clear);
      if (stat_bus.irq_clear != '0) begin
        irq_clear_count <= irq_clear_count + 1;
        irq_clear_last  <= stat_bus.irq_clear;
      end
      if (commit_bus.apply) begin
        apply_count <= apply_count + 1;
      end
      if (commit_bus.done) begin
        done_cycle <= cyc;
      end
    end
  end

  // Results
  int passed = 0;
  int failed = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cyc, what);
    end
  endtask

  // Register lists
  logic [AXIL_ADDR_W-1:0] ro_addr[$] = '{
      REG_ID,
      REG_PARAM,
      REG_VERSION,
      REG_COMMIT_STATUS,
      REG_SLOT_STATUS,
      REG_ESTIMATE,
      REG_ACT_NRB,
      REG_ACT_BUDGET,
      REG_ACT_DET_FLOOR,
      REG_ACT_OUT_SHIFT
  };
  logic [AXIL_ADDR_W-1:0] unaligned_addr[$] = '{12'h001, 12'h022, 12'h043, 12'h105, 12'h20E};
  logic [AXIL_ADDR_W-1:0] strobe_reg[$] = '{
      REG_IRQ_ENABLE,
      REG_INTAKE_LEAD,
      REG_SH_NRB,
      REG_SH_BUDGET,
      REG_SH_DET_FLOOR,
      REG_SH_OUT_SHIFT,
      12'h130,
      12'h134,
      12'h138,
      12'h13C
  };
  logic [AXIL_ADDR_W-1:0] same_cycle_addr[$] = '{REG_INTAKE_LEAD, REG_SH_BUDGET, 12'h1F8};
  string header_name[$] = '{
      "DN_MMSE_ID",
      "DN_MMSE_PARAM",
      "DN_MMSE_VERSION",
      "DN_MMSE_COMMIT",
      "DN_MMSE_COMMIT_STATUS",
      "DN_MMSE_SLOT_STATUS",
      "DN_MMSE_ESTIMATE",
      "DN_MMSE_IRQ_STATUS",
      "DN_MMSE_IRQ_ENABLE",
      "DN_MMSE_CTR_CLEAR",
      "DN_MMSE_INTAKE_LEAD",
      "DN_MMSE_SH_NRB",
      "DN_MMSE_SH_BUDGET",
      "DN_MMSE_SH_DET_FLOOR",
      "DN_MMSE_SH_OUT_SHIFT",
      "DN_MMSE_ACT_NRB",
      "DN_MMSE_ACT_BUDGET",
      "DN_MMSE_ACT_DET_FLOOR",
      "DN_MMSE_ACT_OUT_SHIFT",
      "DN_MMSE_CTR(5)",
      "DN_MMSE_SH_DESC(3,2)",
      "DN_MMSE_ACT_DESC(15,3)",
      "DN_MMSE_ID_VALUE",
      "DN_MMSE_VERSION_VALUE",
      "DN_MMSE_INTAKE_LEAD_RESET",
      "DN_MMSE_SH_BUDGET_RESET",
      "DN_MMSE_SH_DET_FLOOR_RESET",
      "DN_MMSE_SH_OUT_SHIFT_RESET",
      "DN_MMSE_VAL_OK",
      "DN_MMSE_VAL_ILLEGAL_FIELD",
      "DN_MMSE_VAL_PRB_RANGE",
      "DN_MMSE_VAL_LAYERS_ANT",
      "DN_MMSE_VAL_OVERLAP",
      "DN_MMSE_VAL_OVER_BUDGET",
      "DN_MMSE_IRQ_COMMIT_APPLIED",
      "DN_MMSE_IRQ_COMMIT_REJECTED",
      "DN_MMSE_IRQ_LATE",
      "DN_MMSE_IRQ_NEAR_SINGULAR",
      "DN_MMSE_IRQ_EST_ERROR",
      "DN_MMSE_IRQ_EPOCH_MISMATCH",
      "DN_MMSE_IRQ_SHADOW_LOCKED",
      "DN_MMSE_IRQ_UNKNOWN_SLOT",
      "DN_MMSE_CTR_SHADOW_LOCKED",
      "DN_MMSE_CTR_COMMIT_APPLIED",
      "DN_MMSE_CTR_COMMIT_REJECTED",
      "DN_MMSE_DESC_LAYERS_SHIFT",
      "DN_MMSE_DESC_GRAN_SHIFT",
      "DN_MMSE_DESC_PRB_START_SHIFT",
      "DN_MMSE_DESC_PRB_START_MASK",
      "DN_MMSE_COMMIT_STATUS_CODE_SHIFT",
      "DN_MMSE_COMMIT_STATUS_INDEX_SHIFT",
      "DN_MMSE_COMMIT_STATUS_VALID",
      "DN_MMSE_SLOT_STATUS_SLOT_SHIFT",
      "DN_MMSE_SLOT_STATUS_SEEN",
      "DN_MMSE_NCTR",
      "DN_MMSE_CTR(20)",
      "DN_MMSE_CTR_RE_MISSING",
      "DN_MMSE_CTR_RE_TRUNCATED",
      "DN_MMSE_FLAG_EST_MISSING",
      "DN_MMSE_FLAG_TRUNCATED",
      "DN_MMSE_CTR(24)",
      "DN_MMSE_CTR_COV_ACCEPTED",
      "DN_MMSE_CTR_COV_DROPPED",
      "DN_MMSE_CTR_COV_MISSING",
      "DN_MMSE_CTR_RE_COV_MISSING",
      "DN_MMSE_FLAG_COV_MISSING",
      "DN_MMSE_DESC_IRC",
      "DN_MMSE_DESC_COV_GROUP_SHIFT",
      "DN_MMSE_DESC_COV_GROUP_MASK",
      "DN_MMSE_COV4",
      "DN_MMSE_COV8",
      "DN_MMSE_COV16",
      "DN_MMSE_COV32"
  };
  localparam int REJECTION_CASES = 18;
  int commit_probe_offset[$] = '{1, 20, VAL_CYCLES - 1, VAL_CYCLES, VAL_CYCLES + 5};
  logic [31:0] strobe_mask[$] = '{
      32'h0000_01FF,
      32'h0000_FFFF,
      32'h0000_01FF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h0000_001F,
      32'h01FF_37F1,
      32'h0000_01FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  int header_value[$] = '{
      int'(REG_ID),
      int'(REG_PARAM),
      int'(REG_VERSION),
      int'(REG_COMMIT),
      int'(REG_COMMIT_STATUS),
      int'(REG_SLOT_STATUS),
      int'(REG_ESTIMATE),
      int'(REG_IRQ_STATUS),
      int'(REG_IRQ_ENABLE),
      int'(REG_CTR_CLEAR),
      int'(REG_INTAKE_LEAD),
      int'(REG_SH_NRB),
      int'(REG_SH_BUDGET),
      int'(REG_SH_DET_FLOOR),
      int'(REG_SH_OUT_SHIFT),
      int'(REG_ACT_NRB),
      int'(REG_ACT_BUDGET),
      int'(REG_ACT_DET_FLOOR),
      int'(REG_ACT_OUT_SHIFT),
      int'(REG_CTR_BASE) + 4 * 5,
      int'(REG_SH_DESC_BASE) + 16 * 3 + 4 * 2,
      int'(REG_ACT_DESC_BASE) + 16 * 15 + 4 * 3,
      int'(ID_VALUE),
      int'(VERSION_VALUE),
      int'(LEAD_RESET),
      int'(BUDGET_RESET),
      int'(FLOOR_RESET),
      int'(OSHIFT_RESET),
      int'(VAL_OK),
      int'(VAL_ILLEGAL_FIELD),
      int'(VAL_PRB_RANGE),
      int'(VAL_LAYERS_ANT),
      int'(VAL_OVERLAP),
      int'(VAL_OVER_BUDGET),
      IRQ_COMMIT_APPLIED,
      IRQ_COMMIT_REJECTED,
      IRQ_LATE,
      IRQ_NEAR_SINGULAR,
      IRQ_EST_ERROR,
      IRQ_EPOCH_MISMATCH,
      IRQ_SHADOW_LOCKED,
      IRQ_UNKNOWN_SLOT,
      CTR_SHADOW_LOCKED,
      CTR_COMMIT_APPLIED,
      CTR_COMMIT_REJECTED,
      4,
      8,
      16,
      32'h01FF_0000,
      4,
      8,
      32'h0001_0000,
      8,
      32'h0001_0000,
      NCTR,
      int'(REG_CTR_BASE) + 4 * 20,
      CTR_RE_MISSING,
      CTR_RE_TRUNCATED,
      FLAG_EST_MISSING,
      FLAG_TRUNCATED,
      int'(REG_CTR_BASE) + 4 * 24,
      CTR_COV_ACCEPTED,
      CTR_COV_DROPPED,
      CTR_COV_MISSING,
      CTR_RE_COV_MISSING,
      FLAG_COV_MISSING,
      32'h0000_0400,
      12,
      32'h0000_3000,
      int'(COV_4PRB),
      int'(COV_8PRB),
      int'(COV_16PRB),
      int'(COV_32PRB)
  };

  // Slot strobes, scheduled by cycle
  int boundary_at;
  int symbol_at;
  logic [SYM_W-1:0] symbol_index_at;
  logic [SLOT_W-1:0] next_slot;

  assign sym_strobe = (cyc == boundary_at) || (cyc == symbol_at);
  assign sym_index  = (cyc == boundary_at) ? '0 : symbol_index_at;
  assign slot_num   = (cyc == boundary_at) ? next_slot : next_slot - 1'b1;

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // AXI4-Lite master
  int write_cycle;

  task automatic axi_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp, input int aw_delay = 0,
                           input int w_delay = 0);
    bit aw_done = 0;
    bit w_done = 0;
    int wait_count = 0;
    @(negedge clk);
    while (!(aw_done && w_done)) begin
      s_axil_awvalid = !aw_done && (wait_count >= aw_delay);
      s_axil_awaddr  = addr;
      s_axil_wvalid  = !w_done && (wait_count >= w_delay);
      s_axil_wdata   = data;
      s_axil_wstrb   = strb;
      #1;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
      end
      write_cycle = cyc;
      @(negedge clk);
      wait_count++;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (!s_axil_bvalid) begin
      @(negedge clk);
    end
    resp = s_axil_bresp;
  endtask

  task automatic axi_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    #1;
    while (!s_axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) begin
      @(negedge clk);
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
  endtask

  task automatic write_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == expected, $sformatf(
          "%s: write 0x%03h bresp %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic read_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == AXI_OKAY && data == expected, $sformatf(
          "%s: read 0x%03h gave 0x%08h resp %0d, expected 0x%08h", what, addr, data, resp, expected
          ));
  endtask

  // Reference table: register words and validation, computed granule by granule
  typedef struct {
    int code;
    int index;
    dn_slot_drv_t drv;
    bit estimated;
    int estimate;
  } expect_t;

  // Cycle estimate, written from the recurrence of the arithmetic specification. Sums are
  // kept wide and clamped once at the end, which gives the same value and the same first
  // block over the budget as clamping every term, because every term only grows.
  localparam longint ESTIMATE_MAX = (longint'(1) << ESTIMATE_W) - 1;

  function automatic longint ceil_log2(longint value);
    longint bits = 0;
    while ((longint'(1) << bits) < value) bits++;
    return bits;
  endfunction

  function automatic longint padded_size(longint layers);
    return (layers <= 2) ? 2 : ((layers <= 4) ? 4 : 8);
  endfunction

  function automatic longint tri_count(longint size);
    return size * (size + 1) / 2;
  endfunction

  // Front cycles of one granule
  function automatic longint front_cost(longint layers, longint beats, longint chunks);
    longint q = beats;
    if (chunks * tri_count(layers) > q) q = chunks * tri_count(layers);
    if (tri_count(padded_size(layers)) > q) q = tri_count(padded_size(layers));
    return q;
  endfunction

  // Filter front end, latency and cost per granule
  function automatic longint filter_load(longint layers);
    longint m = (layers + 1) / 2;
    return (m <= 1) ? 6 : m * (m + 1) + 5;
  endfunction

  function automatic longint largest_divisor(longint value, longint limit);
    longint divisor = 1;
    for (longint k = 2; k <= limit; k++) if (value % k == 0) divisor = k;
    return divisor;
  endfunction

  function automatic longint filter_ants();
    longint ants = longint'(FILT_MACS) / (longint'(NLAYER) * longint'(NLAYER));
    if (16 / longint'(NLAYER) < ants) ants = 16 / longint'(NLAYER);
    if (longint'(EQ_ANT_PER_CYCLE) < ants) ants = longint'(EQ_ANT_PER_CYCLE);
    return (ants < 1) ? 1 : ants;
  endfunction

  function automatic longint filter_rows();
    longint limit = longint'(FILT_MACS) / longint'(NLAYER);
    if (FILT_MACS >= NLAYER * NLAYER) return longint'(NLAYER);
    return largest_divisor(longint'(NLAYER), (limit < 1) ? 1 : limit);
  endfunction

  function automatic longint filter_terms();
    if (FILT_MACS >= NLAYER) return longint'(NLAYER);
    return largest_divisor(longint'(NLAYER), longint'(FILT_MACS));
  endfunction

  // Filter geometry of the build
  localparam bit FILTER_WIDE = FILT_MACS >= NLAYER * NLAYER;
  localparam longint FILTER_GROUPS = longint'(NANT) / filter_ants();
  localparam longint FILTER_ROWS = filter_rows();
  localparam longint FILTER_PASS = FILTER_GROUPS * (longint'(NLAYER) / FILTER_ROWS) *
      (longint'(NLAYER) / filter_terms());
  localparam longint FILTER_ENTRIES = !FILTER_WIDE ? 2 : ((FILTER_PASS < 8) ? 16 : 8);

  function automatic longint filter_latency(longint layers);
    if (FILTER_WIDE) return 3 * FILTER_GROUPS + longint'(NLAYER) + 38 + filter_load(layers);
    return FILTER_PASS + 2 * longint'(NANT) * longint'(NLAYER) / FILTER_ROWS +
        22 * longint'(NLAYER) + 34 + filter_load(layers);
  endfunction

  // Filter cycles of a granule behind granules of at most layers_max layers
  function automatic longint filter_cost(longint layers, longint layers_max);
    longint cost = FILTER_PASS + 1;
    longint follow = (filter_latency(layers_max) + FILTER_ENTRIES) / FILTER_ENTRIES;
    if (filter_load(layers) > cost) cost = filter_load(layers);
    if (follow > cost) cost = follow;
    if (longint'(INV_II) > cost) cost = longint'(INV_II);
    if (!FILTER_WIDE && 22 * longint'(NLAYER) + 1 > cost) cost = 22 * longint'(NLAYER) + 1;
    return cost;
  endfunction

  // Inverter step latency
  function automatic longint inverter_latency(longint ii);
    case (ii)
      1: return 94;
      2: return 104;
      4: return 122;
      8: return 146;
      64: return 492;
      default: $fatal(1, "no inverter step latency for INV_II %0d", ii);
    endcase
    return 0;
  endfunction

  // Only the allocations and the budget of the table are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic longint spec_estimate(dn_slot_cfg_t t, output int over_index);
    longint nant = longint'(NANT);
    longint nlayer = longint'(NLAYER);
    longint ii = longint'(INV_II);
    longint alpha = inverter_latency(ii);
    longint beats = nant * nlayer / 16;
    longint chunks = nant / longint'(GRAM_MACS);
    longint levels = ceil_log2(longint'(GRAM_MACS));
    longint layer_of[$];
    int alloc_of[$];
    int group_of[$];
    longint cov_beats_n = longint'(cov_beats(NANT));
    longint cinv_idle = longint'(cinv_latency(NANT, CINV_MACS));
    longint cinv_shared = longint'(cinv_follow_latency(NANT, CINV_MACS));
    longint cinv_gap = longint'(cinv_interval(NANT, CINV_MACS));
    int contexts = cinv_contexts(NANT, CINV_MACS);
    longint wht_lat = longint'(wht_latency(NANT, NLAYER, WHT_MACS));
    longint wht_gap = longint'(wht_interval(NANT, NLAYER, WHT_MACS));
    longint cov_start[$];
    longint cov_ready[$];
    longint cov_front[$];
    int groups = 0;
    longint block_first[$];
    longint block_size[$];
    longint start_of[$];
    longint release_of[$];
    longint front = 0;
    longint gram_at = 0;
    longint layers_max = 0;
    longint free_at = 0;
    longint filter_end = 0;
    longint total = 0;

    over_index = -1;

    // Granule list and its blocks, with the covariance group of each IRC granule or -1
    for (int a = 0; a < NALLOC; a++) begin
      if (t.alloc[a].enable) begin
        int per_granule = 1 << t.alloc[a].gran;
        int count = (int'(t.alloc[a].prb_count) + per_granule - 1) / per_granule;
        int group_prbs = 4 << t.alloc[a].cov_group;
        for (int k = 0; k < count; k++) begin
          layer_of.push_back(longint'(t.alloc[a].layers));
          alloc_of.push_back(a);
          group_of.push_back(t.alloc[a].irc ? groups + k * per_granule / group_prbs : -1);
        end
        if (t.alloc[a].irc) groups += (int'(t.alloc[a].prb_count) + group_prbs - 1) / group_prbs;
      end
    end
    for (int g = 0; g < groups; g++) begin
      cov_start.push_back(0);
      cov_ready.push_back(0);
      cov_front.push_back(0);
    end
    front = longint'(groups) * cov_beats_n;
    for (int g = 0; g < layer_of.size(); g++) begin
      if (g == 0 || padded_size(layer_of[g]) != padded_size(layer_of[g-1]) ||
          block_size[$] == 32) begin
        block_first.push_back(longint'(g));
        block_size.push_back(0);
      end
      block_size[$]++;
    end

    // Step the recurrence over the blocks
    foreach (block_first[b]) begin
      longint n = block_size[b];
      longint s0 = block_first[b];
      longint e0 = s0 + n;
      longint size = padded_size(layer_of[s0]);
      longint steps = (size == 8) ? 10 : 1;
      longint g_sum = 0;
      longint wait_ring = 0;
      longint w_time;
      longint u_time;
      longint reads;
      longint lead;
      longint t_start;
      longint d_start;
      longint estimate_b;
      for (longint g = s0; g < e0; g++) begin
        longint q = front_cost(layer_of[g], beats, chunks);
        int c = group_of[g];
        if (c >= 0 && wht_gap > q) q = wht_gap;
        if (c < 0 && g > 0 && group_of[g-1] >= 0) front += wht_lat;

        // First granule of a covariance group: the group's start and inverse
        if (c >= 0 && (g == 0 || group_of[g-1] != c)) begin
          longint cs = 1 + (longint'(c) + 1) * cov_beats_n - 1 + 7;
          if (c > 0 && cov_start[c-1] + cinv_gap > cs) cs = cov_start[c-1] + cinv_gap;
          if (c >= contexts && cov_ready[c-contexts] > cs) cs = cov_ready[c-contexts];
          if (c >= 4 && cov_front[c-4] + wht_lat + 2 > cs) cs = cov_front[c-4] + wht_lat + 2;
          cov_start[c] = cs;
          if (c == groups - 1 && (c == 0 || cs >= cov_ready[c-1])) cov_ready[c] = cs + cinv_idle;
          else cov_ready[c] = cs + cinv_shared;
          if (cov_ready[c] + 3 > front) front = cov_ready[c] + 3;
        end
        front += q;
        if (q == beats && (g == s0 || alloc_of[g] != alloc_of[g-1])) front++;
        if (c >= 0) cov_front[c] = front;
        if (layer_of[g] > layers_max) layers_max = layer_of[g];
        g_sum += filter_cost(layer_of[g], layers_max);
      end
      w_time = (n * ii + alpha) * (steps - 1) + alpha;
      u_time = steps * (n * ii + alpha) - alpha + 1;
      reads = chunks * tri_count(layer_of[e0-1]);
      lead = 1 + 3 - 2 + ((beats < reads) ? beats : reads);
      // A block that ends in an IRC granule reaches the Gram unit after the whitening
      if (group_of[e0-1] >= 0) lead += wht_lat;
      if (e0 - 65 >= 0) begin
        longint j = e0 - 65;
        for (int d = 0; d < b; d++) begin
          longint reuse = (block_first[d] + 64 > s0) ? block_first[d] + 64 : s0;
          longint front_ring;
          // The first granule that waits for a slot of block d commits P (P + 1) / 2 + 7
          // after the release of that slot, and the rest follow at the larger of q and II
          if (block_first[d] <= j && block_first[d] + block_size[d] + 64 > s0) begin
            longint step = front_cost(layer_of[e0-1], beats, chunks);
            if (group_of[e0-1] >= 0 && wht_gap > step) step = wht_gap;
            if (ii > step) step = ii;
            front_ring = release_of[d] + (reuse - 64 - block_first[d]) * ii +
                (e0 - reuse - 1) * step - lead - levels - 7;
            if (front_ring > front) front = front_ring;
          end
          if (block_first[d] <= j && j < block_first[d] + block_size[d]) begin
            longint l_last = layer_of[block_first[d]+block_size[d]-1];
            wait_ring = start_of[d] + (j - block_first[d]) * filter_cost(l_last, l_last) +
                filter_load(padded_size(l_last)) - 4 + 2;
          end
        end
      end
      t_start = front + lead + 14 + levels + tri_count(size) + 3;
      if (gram_at + n * tri_count(size) > t_start) t_start = gram_at + n * tri_count(size);
      gram_at = t_start;
      if (free_at > t_start) t_start = free_at;
      if (wait_ring > t_start) t_start = wait_ring;
      free_at = t_start + u_time;
      release_of.push_back(t_start + w_time + ii);
      d_start = t_start + w_time + ii - 1 + 3;
      if (filter_end > d_start) d_start = filter_end;
      start_of.push_back(d_start);
      filter_end = d_start + g_sum;
      estimate_b = filter_end + filter_latency(layers_max) + 2 -
          filter_cost(layer_of[e0-1], layers_max);
      if (over_index < 0 && estimate_b > longint'(t.budget)) over_index = alloc_of[e0-1];
      total = estimate_b;
    end
    return (total > ESTIMATE_MAX) ? ESTIMATE_MAX : total;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic dn_slot_cfg_t table_reset();
    dn_slot_cfg_t t;
    t = '0;
    t.nrb = PRB_W'(NRB_MAX);
    t.budget = 16'd11880;
    t.det_floor = 24'd16;
    t.out_shift = 5'd12;
    return t;
  endfunction

  // Descriptors in the order of the CTRL, COUNT, NOISE and MASK fields
  function automatic dn_alloc_t mmse_alloc(logic enable, logic [LAYER_W-1:0] layers,
                                           logic [1:0] gran, logic [PRB_W-1:0] prb_start,
                                           logic [PRB_W-1:0] prb_count,
                                           logic [NOISE_W-1:0] noise_var,
                                           logic [MASK_W-1:0] ant_mask);
    dn_alloc_t alloc;
    alloc = '0;
    alloc.enable = enable;
    alloc.layers = layers;
    alloc.gran = gran;
    alloc.prb_start = prb_start;
    alloc.prb_count = prb_count;
    alloc.noise_var = noise_var;
    alloc.ant_mask = ant_mask;
    return alloc;
  endfunction

  function automatic dn_alloc_t irc_alloc(dn_alloc_t alloc, logic [COVG_W-1:0] cov_group);
    alloc.irc = 1'b1;
    alloc.cov_group = cov_group;
    return alloc;
  endfunction

  function automatic logic [31:0] table_word(dn_slot_cfg_t t, int offset);
    int a;
    int w;
    if (offset < 16) begin
      case (offset / 4)
        0: return {23'd0, t.nrb};
        1: return {16'd0, t.budget};
        2: return {8'd0, t.det_floor};
        default: return {27'd0, t.out_shift};
      endcase
    end
    a = (offset - 16) / 4;
    w = (offset - 16) % 4;
    case (w)
      0:
      return {
        7'd0,
        t.alloc[a].prb_start,
        2'd0,
        t.alloc[a].cov_group,
        1'b0,
        t.alloc[a].irc,
        t.alloc[a].gran,
        t.alloc[a].layers,
        3'd0,
        t.alloc[a].enable
      };
      1: return {23'd0, t.alloc[a].prb_count};
      2: return t.alloc[a].noise_var;
      default: return t.alloc[a].ant_mask;
    endcase
  endfunction

  function automatic int ones(logic [31:0] mask);
    int count = 0;
    for (int k = 0; k < NANT; k++) begin
      count += int'(mask[k]);
    end
    return count;
  endfunction

  // The output scale takes no part in validation
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic expect_t table_expect(dn_slot_cfg_t t);
    expect_t e;
    int list_psize[$];
    int run;
    int cov_total;
    e.code  = 0;
    e.index = 0;
    e.drv   = '0;
    e.estimated = 1'b0;
    e.estimate = 0;

    // Fault search
    if (t.nrb == 0 || int'(t.nrb) > NRB_MAX || t.budget == 0 || t.det_floor == 0 ||
        t.det_floor >= (1 << 23)) begin
      e.code = 1;
    end
    for (int a = 0; a < NALLOC && e.code == 0; a++) begin
      if (t.alloc[a].enable) begin
        if (t.alloc[a].layers == 0 || int'(t.alloc[a].layers) > NLAYER || t.alloc[a].gran == 3 ||
            t.alloc[a].prb_count == 0) begin
          e.code = 1;
        end else if (int'(t.alloc[a].prb_start) + int'(t.alloc[a].prb_count) > int'(t.nrb)) begin
          e.code = 2;
        end else if (int'(t.alloc[a].layers) > ones(t.alloc[a].ant_mask)) begin
          e.code = 3;
        end else begin
          for (int j = 0; j < a; j++) begin
            int start_a = int'(t.alloc[a].prb_start);
            int start_j = int'(t.alloc[j].prb_start);
            int end_a = start_a + int'(t.alloc[a].prb_count);
            int end_j = start_j + int'(t.alloc[j].prb_count);
            if (t.alloc[j].enable && start_j < end_a && start_a < end_j) begin
              e.code = 4;
            end
          end
        end
        if (e.code != 0) begin
          e.index = a;
        end
      end
    end
    if (e.code != 0) begin
      return e;
    end

    // Granule list
    for (int a = 0; a < NALLOC; a++) begin
      if (t.alloc[a].enable) begin
        int per_granule = 1 << t.alloc[a].gran;
        int count = (int'(t.alloc[a].prb_count) + per_granule - 1) / per_granule;
        int psize = t.alloc[a].layers <= 2 ? 1 : (t.alloc[a].layers <= 4 ? 2 : 3);
        e.drv.alloc[a].gran_count = GIDX_W'(count);
        e.drv.alloc[a].gran_base = GIDX_W'(list_psize.size());
        e.drv.alloc[a].psize = 2'(psize);
        repeat (count) list_psize.push_back(psize);
      end
    end
    e.drv.gran_total = (GIDX_W + 1)'(list_psize.size());

    // Covariance groups, listed ahead of the granules
    cov_total = 0;
    for (int a = 0; a < NALLOC; a++) begin
      if (t.alloc[a].enable) begin
        int group_prbs = 4 << t.alloc[a].cov_group;
        int count = t.alloc[a].irc ? (int'(t.alloc[a].prb_count) + group_prbs - 1) / group_prbs : 0;
        e.drv.alloc[a].cov_count = GIDX_W'(count);
        e.drv.alloc[a].cov_base = GIDX_W'(cov_total);
        cov_total += count;
      end
    end
    e.drv.cov_total = GIDX_W'(cov_total);

    // Blocks
    run = 0;
    for (int p = 0; p < list_psize.size(); p++) begin
      run++;
      if (p == list_psize.size() - 1 || list_psize[p+1] != list_psize[p] || run == GRAN_BLOCK) begin
        e.drv.block_last[p] = 1'b1;
        run = 0;
      end
    end

    // Budget check
    begin
      int over_index;
      e.estimated = 1'b1;
      e.estimate  = int'(spec_estimate(t, over_index));
      if (over_index >= 0) begin
        e.code  = 5;
        e.index = over_index;
      end
    end
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic write_table(input dn_slot_cfg_t t);
    for (int offset = 0; offset < 16 + 4 * NALLOC; offset++) begin
      logic [AXIL_ADDR_W-1:0] addr;
      addr = (offset < 16) ? AXIL_ADDR_W'(12'h040 + 4 * (offset / 4)) :
          AXIL_ADDR_W'(12'h100 + 4 * (offset - 16));
      if (offset < 16 && offset % 4 != 0) begin
        continue;
      end
      write_expect(addr, table_word(t, offset), AXI_OKAY, "table write");
    end
  endtask

  task automatic check_active_regs(input dn_slot_cfg_t t, input string what);
    logic [31:0] data;
    logic [1:0] resp;
    int bad = 0;
    for (int offset = 0; offset < 16 + 4 * NALLOC; offset++) begin
      logic [AXIL_ADDR_W-1:0] addr;
      if (offset < 16 && offset % 4 != 0) begin
        continue;
      end
      addr = (offset < 16) ? AXIL_ADDR_W'(12'h050 + 4 * (offset / 4)) :
          AXIL_ADDR_W'(12'h200 + 4 * (offset - 16));
      axi_read(addr, data, resp);
      if (resp != AXI_OKAY || data != table_word(t, offset)) begin
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d active registers differ", what, bad));
  endtask

  // Compare every validation result with the reference
  int validations = 0;
  int over_budget = 0;

  initial begin
    forever begin
      expect_t ex;
      @(posedge clk);
      if (!(rst_n && commit_bus.done)) continue;
      ex = table_expect(commit_bus.shadow);
      validations++;
      over_budget += int'(ex.code == 5);
      check(commit_bus.code == 4'(ex.code) && commit_bus.ok == (ex.code == 0) &&
            (ex.code == 0 || commit_bus.alloc_idx == ALLOC_W'(ex.index)), $sformatf(
            "validation result code %0d index %0d, expected code %0d index %0d",
            commit_bus.code,
            commit_bus.alloc_idx,
            ex.code,
            ex.index
            ));
      if (ex.estimated) begin
        check(int'(commit_bus.estimate) == ex.estimate, $sformatf(
              "cycle estimate %0d, expected %0d", commit_bus.estimate, ex.estimate));
        model_estimate = ex.estimate;
      end
    end
  end

  // Table generators
  function automatic dn_slot_cfg_t table_random();
    dn_slot_cfg_t t;
    int nrb;
    int cursor;
    int order[$];
    t = table_reset();
    nrb = 1 + ($urandom % NRB_MAX);
    t.nrb = PRB_W'(nrb);
    t.budget = 16'($urandom_range(20000, 65535));
    t.det_floor = 24'($urandom_range(1, (1 << 23) - 1));
    t.out_shift = 5'($urandom);
    for (int a = 0; a < NALLOC; a++) begin
      order.push_back(a);
    end
    order.shuffle();

    // Lay disjoint PRB ranges over the carrier in a random index order
    cursor = 0;
    foreach (order[k]) begin
      int a = order[k];
      int gap = ($urandom % 4 == 0) ? $urandom % 8 : 0;
      int room = nrb - cursor - gap;
      int count;
      t.alloc[a].noise_var = $urandom;
      t.alloc[a].layers = LAYER_W'($urandom_range(1, NLAYER));
      t.alloc[a].gran = 2'($urandom % 3);
      t.alloc[a].ant_mask = $urandom | 32'h0000_00FF;
      t.alloc[a].irc = ($urandom % 3 == 0);
      t.alloc[a].cov_group = COVG_W'($urandom);
      if (room <= 0 || $urandom % 5 == 0) begin
        t.alloc[a].enable = 1'b0;
        t.alloc[a].prb_start = PRB_W'($urandom);
        t.alloc[a].prb_count = PRB_W'($urandom);
        continue;
      end
      count = ($urandom % 3 == 0) ? $urandom_range(1, room) : $urandom_range(1, (room + 7) / 8);
      t.alloc[a].enable = 1'b1;
      t.alloc[a].prb_start = PRB_W'(cursor + gap);
      t.alloc[a].prb_count = PRB_W'(count);
      cursor += gap + count;
    end
    return t;
  endfunction

  // Commit control
  task automatic commit(output int accept_cycle, output logic [1:0] resp);
    axi_write(REG_COMMIT, 32'h1, 4'hF, resp);
    accept_cycle = write_cycle;
  endtask

  task automatic boundary_now(input logic [SLOT_W-1:0] slot);
    @(negedge clk);
    next_slot   = slot;
    boundary_at = cyc;
    @(negedge clk);
  endtask

  // Keep the reference of the tables in force
  dn_slot_cfg_t model_active;
  dn_slot_cfg_t model_previous;
  dn_slot_drv_t model_active_drv;
  logic [EPOCH_W-1:0] model_epoch;
  logic [SLOT_W-1:0] slot_counter;

  int model_estimate;

  task automatic model_reset();
    model_estimate = 0;
    model_active = table_reset();
    model_previous = table_reset();
    model_active_drv = '0;
    model_epoch = '0;
    slot_counter = 8'd0;
  endtask

  // Run a boundary and check the tables and contexts it leaves
  task automatic boundary_check(input bit expect_apply, input dn_slot_cfg_t applied,
                                input dn_slot_drv_t applied_drv, input string what);
    int old_value = apply_count;
    dn_slot_ctx_t cur_before;
    cur_before   = cfg_bus.cur;
    slot_counter = slot_counter + 1'b1;
    @(negedge clk);
    next_slot   = slot_counter;
    boundary_at = cyc;
    #1;
    check(commit_bus.apply == expect_apply, $sformatf(
          "%s: apply %0b in the boundary cycle", what, commit_bus.apply));
    check(cfg_bus.active == model_active, $sformatf("%s: active changed before the edge", what));
    @(negedge clk);
    model_previous = model_active;
    if (expect_apply) begin
      model_active = applied;
      model_active_drv = applied_drv;
      model_epoch = model_epoch + 1'b1;
    end
    check(apply_count == old_value + int'(expect_apply), $sformatf("%s: apply count", what));
    check(cfg_bus.boundary == 1'b1, $sformatf("%s: boundary not shown", what));
    check(cfg_bus.active == model_active, $sformatf("%s: active table", what));
    check(cfg_bus.previous == model_previous, $sformatf("%s: previous table", what));
    check(cfg_bus.active_drv == model_active_drv, $sformatf("%s: active derived values", what));
    check(active_epoch == model_epoch, $sformatf(
          "%s: epoch %0d, expected %0d", what, active_epoch, model_epoch));
    check(cfg_bus.cur == {1'b1, slot_counter, model_epoch}, $sformatf("%s: current context", what));
    check(cfg_bus.prev == cur_before, $sformatf("%s: previous context", what));
    @(negedge clk);
    check(cfg_bus.boundary == 1'b0, $sformatf("%s: boundary longer than one cycle", what));
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    boundary_at = -1;
    symbol_at = -1;
    wait_cycles(3);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] expected_param;
    $display("[%0d] reset values and access types", cyc);
    expected_param = {7'd0, 9'(NRB_MAX), 4'd0, 4'(NLAYER), 2'd0, 6'(NANT)};
    read_expect(REG_ID, 32'h444E4D31, "ID");
    read_expect(REG_PARAM, expected_param, "PARAM");
    read_expect(REG_VERSION, 32'h0000_0100, "VERSION");
    read_expect(REG_COMMIT, 0, "COMMIT");
    read_expect(REG_COMMIT_STATUS, 0, "COMMIT_STATUS");
    read_expect(REG_SLOT_STATUS, 0, "SLOT_STATUS");
    read_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    read_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    read_expect(REG_CTR_CLEAR, 0, "CTR_CLEAR");
    read_expect(REG_INTAKE_LEAD, 2048, "INTAKE_LEAD");
    for (int offset = 0; offset < 16 + 4 * NALLOC; offset += (offset < 16) ? 4 : 1) begin
      logic [AXIL_ADDR_W-1:0] sh_addr;
      logic [AXIL_ADDR_W-1:0] act_addr;
      if (offset < 16) begin
        sh_addr  = AXIL_ADDR_W'(12'h040 + offset);
        act_addr = AXIL_ADDR_W'(12'h050 + offset);
      end else begin
        sh_addr  = AXIL_ADDR_W'(12'h100 + 4 * (offset - 16));
        act_addr = AXIL_ADDR_W'(12'h200 + 4 * (offset - 16));
      end
      read_expect(sh_addr, table_word(table_reset(), offset), "shadow reset");
      read_expect(act_addr, table_word(table_reset(), offset), "active reset");
    end
    for (int i = 0; i < NCTR; i++) begin
      read_expect(AXIL_ADDR_W'(12'h080 + 4 * i), ctr_value[i], "CTR");
    end

    // Writes to read-only registers change nothing
    foreach (ro_addr[k]) begin
      write_expect(ro_addr[k], 32'hFFFF_FFFF, AXI_SLVERR, "read-only");
    end
    for (int a = 0; a < 64; a++) begin
      write_expect(AXIL_ADDR_W'(12'h200 + 4 * a), 32'hFFFF_FFFF, AXI_SLVERR, "ACT_DESC");
    end
    for (int i = 0; i < NCTR; i++) begin
      write_expect(AXIL_ADDR_W'(12'h080 + 4 * i), 32'hFFFF_FFFF, AXI_SLVERR, "CTR");
    end
    read_expect(REG_ID, 32'h444E4D31, "ID after write");
    read_expect(REG_COMMIT_STATUS, 0, "COMMIT_STATUS after write");
    read_expect(REG_ACT_NRB, NRB_MAX, "ACT_NRB after write");
    read_expect(REG_ACT_OUT_SHIFT, 12, "ACT_OUT_SHIFT after write");
    check(cfg_bus.active == table_reset(), "active table after read-only writes");
    check(cfg_bus.previous == table_reset(), "previous table after reset");
    check(cfg_bus.active_drv == '0 && cfg_bus.previous_drv == '0, "derived values after reset");
    check(cfg_bus.cur == '0 && cfg_bus.prev == '0, "contexts invalid after reset");
    check(cfg_bus.intake_lead == 16'd2048, "intake lead on the bus");
    check(active_epoch == 0, "epoch after reset");
  endtask


  function automatic bit is_mapped(logic [AXIL_ADDR_W-1:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr inside {REG_ID, REG_PARAM, REG_VERSION, REG_COMMIT, REG_COMMIT_STATUS}) return 1;
    if (addr == REG_SLOT_STATUS) return 1;
    if (addr == REG_ESTIMATE) return 1;
    if (addr inside {REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CTR_CLEAR, REG_ABORT, REG_INTAKE_LEAD})
      return 1;
    if (addr >= 12'h040 && addr <= 12'h05C) return 1;
    if (addr >= REG_CTR_BASE && addr < REG_CTR_BASE + AXIL_ADDR_W'(4 * NCTR)) return 1;
    if (addr >= 12'h100 && addr <= 12'h2FC) return 1;
    return 0;
  endfunction

  task automatic test_unmapped();
    logic [31:0] data;
    logic [1:0] resp;
    int bad_read = 0;
    int bad_write = 0;
    int unmapped = 0;
    $display("[%0d] unmapped addresses", cyc);
    for (int addr = 0; addr < 4096; addr += 4) begin
      axi_read(AXIL_ADDR_W'(addr), data, resp);
      if (is_mapped(AXIL_ADDR_W'(addr)) != (resp == AXI_OKAY)) begin
        bad_read++;
      end
      if (!is_mapped(AXIL_ADDR_W'(addr))) begin
        unmapped++;
        if (data != 0) begin
          bad_read++;
        end
        axi_write(AXIL_ADDR_W'(addr), 32'hFFFF_FFFF, 4'hF, resp);
        if (resp != AXI_SLVERR) begin
          bad_write++;
        end
      end
    end

    // Unaligned addresses are not listed
    foreach (unaligned_addr[k]) begin
      axi_read(unaligned_addr[k], data, resp);
      check(resp == AXI_SLVERR, $sformatf("unaligned read 0x%03h", unaligned_addr[k]));
      write_expect(unaligned_addr[k], 32'hFFFF_FFFF, AXI_SLVERR, "unaligned write");
    end
    check(unmapped == 1024 - 12 - 8 - NCTR - 128, $sformatf("unmapped word count %0d", unmapped));

    // Read the truncated-RE counter and the last counter at their fixed addresses
    read_expect(AXIL_ADDR_W'(12'h0D0), ctr_value[20], "CTR[20] at 0x0D0");
    read_expect(AXIL_ADDR_W'(12'h0D4), ctr_value[21], "CTR[21] at 0x0D4");
    read_expect(AXIL_ADDR_W'(12'h0E0), ctr_value[24], "CTR[24] at 0x0E0");
    axi_read(AXIL_ADDR_W'(12'h0E4), data, resp);
    check(resp == AXI_SLVERR && data == 0, "no counter at 0x0E4");
    check(bad_read == 0, $sformatf("%0d reads with the wrong response", bad_read));
    check(bad_write == 0, $sformatf("%0d unmapped writes accepted", bad_write));
    check(cfg_bus.active == table_reset() && commit_bus.shadow == table_reset(),
          "tables after unmapped writes");
    read_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after unmapped writes");
    read_expect(REG_INTAKE_LEAD, 2048, "INTAKE_LEAD after unmapped writes");
  endtask


  task automatic test_strobes();
    logic [ 1:0] resp;
    logic [31:0] value;
    logic [31:0] expected;
    $display("[%0d] byte strobes", cyc);

    // Merge each strobe pattern into the register's current value
    foreach (strobe_reg[k]) begin
      expected = 0;
      write_expect(strobe_reg[k], 0, AXI_OKAY, "strobe clear");
      for (int s = 1; s < 16; s++) begin
        value = $urandom;
        axi_write(strobe_reg[k], value, 4'(s), resp);
        check(resp == AXI_OKAY, "strobe write response");
        for (int b = 0; b < 4; b++) begin
          if (s[b]) expected[8*b+:8] = value[8*b+:8];
        end
        read_expect(strobe_reg[k], expected & strobe_mask[k], $sformatf("strobe %04b", 4'(s)));
      end
    end

    // Restore
    write_expect(REG_IRQ_ENABLE, 0, AXI_OKAY, "restore");
    write_expect(REG_INTAKE_LEAD, 2048, AXI_OKAY, "restore");
    write_table(table_reset());
    check(commit_bus.shadow == table_reset(), "shadow restored");
    check(cfg_bus.intake_lead == 16'd2048, "intake lead restored");
  endtask


  // End an abort as the output unit would
  task automatic abort_finish(input string what);
    @(negedge clk);
    abort_done = 1'b1;
    @(negedge clk);
    abort_done = 1'b0;
    read_expect(REG_ABORT, 0, $sformatf("%s: ABORT reads 0 after completion", what));
  endtask

  task automatic test_abort();
    logic [1:0] resp;
    int req_before;
    int accept_cycle;
    logic gen_before;
    logic [EPOCH_W-1:0] epoch_before;
    $display("[%0d] abort register and aborted contexts", cyc);
    read_expect(REG_ABORT, 0, "ABORT idle");

    // Writes that request nothing
    req_before = abort_req_count;
    write_expect(REG_ABORT, 0, AXI_OKAY, "ABORT write of 0");
    axi_write(REG_ABORT, 32'h1, 4'b1110, resp);
    check(resp == AXI_OKAY && abort_req_count == req_before, "ABORT write without byte 0");

    // A request ends both contexts, one cycle after the accept cycle
    boundary_now(8'd40);
    boundary_now(8'd41);
    wait_cycles(1);
    check(!abort_bus.cur_aborted && !abort_bus.prev_aborted, "contexts not aborted before");
    gen_before   = abort_bus.gen;
    epoch_before = active_epoch;
    write_expect(REG_ABORT, 32'h1, AXI_OKAY, "ABORT request");
    wait_cycles(1);
    check(abort_req_count == req_before + 1, "one abort request");
    check(abort_start_cycle == abort_req_cycle + 1, $sformatf(
          "start in cycle %0d, request in %0d", abort_start_cycle, abort_req_cycle));
    check(abort_bus.cur_aborted && abort_bus.prev_aborted, "both contexts aborted");
    check(abort_bus.gen != gen_before, "abort generation toggled");
    check(active_epoch == epoch_before && cfg_bus.cur.slot == 8'd41, "epoch and slot kept");
    read_expect(REG_ABORT, 1, "ABORT busy");
    write_expect(REG_ABORT, 32'h1, AXI_SLVERR, "ABORT while busy");
    write_expect(REG_ABORT, 32'h0, AXI_SLVERR, "ABORT write of 0 while busy");
    check(abort_req_count == req_before + 1, "no request while busy");

    // The next slot runs normally, and the aborted one leaves with the previous context
    boundary_now(8'd42);
    wait_cycles(1);
    check(!abort_bus.cur_aborted && abort_bus.prev_aborted, "aborted slot moved to previous");
    boundary_now(8'd43);
    wait_cycles(1);
    check(!abort_bus.cur_aborted && !abort_bus.prev_aborted, "aborted slot gone");
    abort_finish("first abort");

    // An abort accepted in a boundary cycle spares the slot that starts there
    @(negedge clk);
    accept_cycle = cyc;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = REG_ABORT;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h1;
    s_axil_wstrb = 4'h1;
    slot_counter = slot_counter + 1'b1;
    next_slot = 8'd44;
    boundary_at = accept_cycle;
    #1;
    check(s_axil_awready && s_axil_wready && abort_bus.req, "abort accepted in the boundary cycle");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    check(s_axil_bvalid && s_axil_bresp == AXI_OKAY, "abort response");
    check(cfg_bus.cur.slot == 8'd44 && !abort_bus.cur_aborted && abort_bus.prev_aborted,
          "slot of the boundary cycle runs, the one before is aborted");
    abort_finish("abort in a boundary cycle");

    // A commit that is pending goes on and is applied at the next boundary
    begin
      int applies_before;
      applies_before = apply_count;
      commit(accept_cycle, resp);
      check(resp == AXI_OKAY, "commit accepted before the abort");
      write_expect(REG_ABORT, 32'h1, AXI_OKAY, "ABORT while a commit validates");
      wait_cycles(VAL_CYCLES + 2);
      check(commit_bus.pending, "commit still pending after the abort");
      boundary_now(8'd45);
      check(apply_count == applies_before + 1, "commit applied at the boundary after the abort");
      model_previous = model_active;
      model_active = cfg_bus.active;
      model_active_drv = cfg_bus.active_drv;
      model_epoch = model_epoch + 1'b1;
      abort_finish("abort with a commit");
    end
  endtask

  task automatic test_irq_and_counters();
    int old_value;
    $display("[%0d] interrupt and counter controls", cyc);
    irq_status_value = 9'h1A5;
    read_expect(REG_IRQ_STATUS, 32'h1A5, "IRQ_STATUS follows the status");
    old_value = irq_clear_count;
    write_expect(REG_IRQ_STATUS, 32'h0000_0F3C, AXI_OKAY, "IRQ_STATUS clear");
    wait_cycles(1);
    check(irq_clear_count == old_value + 1 && irq_clear_last == 9'h13C, $sformatf(
          "irq_clear mask 0x%03h", irq_clear_last));
    begin
      logic [1:0] resp;
      axi_write(REG_IRQ_STATUS, 32'hFF, 4'b1110, resp);
      check(resp == AXI_OKAY && irq_clear_count == old_value + 1,
            "IRQ_STATUS clear without byte 0");
      axi_write(REG_IRQ_STATUS, 32'h1FF, 4'b0010, resp);
      wait_cycles(1);
      check(resp == AXI_OKAY && irq_clear_count == old_value + 2 && irq_clear_last == 9'h100,
            $sformatf("IRQ_STATUS clear in byte 1 only, mask 0x%03h", irq_clear_last));
      axi_write(REG_IRQ_STATUS, 32'h1FF, 4'b0001, resp);
      wait_cycles(1);
      check(resp == AXI_OKAY && irq_clear_count == old_value + 3 && irq_clear_last == 9'h0FF,
            $sformatf("IRQ_STATUS clear in byte 0 only, mask 0x%03h", irq_clear_last));
    end
    write_expect(REG_IRQ_ENABLE, 32'hFFFF_FF5A, AXI_OKAY, "IRQ_ENABLE");
    check(stat_bus.irq_enable == 9'h15A, "irq_enable on the bus");
    write_expect(REG_IRQ_ENABLE, 0, AXI_OKAY, "IRQ_ENABLE");
    old_value = ctr_clear_count;
    write_expect(REG_CTR_CLEAR, 32'h0, AXI_OKAY, "CTR_CLEAR with bit 0 clear");
    wait_cycles(1);
    check(ctr_clear_count == old_value, "counter clear without bit 0");
    write_expect(REG_CTR_CLEAR, 32'h1, AXI_OKAY, "CTR_CLEAR");
    wait_cycles(1);
    check(ctr_clear_count == old_value + 1, "counter clear pulse");
    read_expect(REG_CTR_CLEAR, 0, "CTR_CLEAR reads 0");
    irq_status_value = '0;

    // Non-zero symbols leave the slot alone
    @(negedge clk);
    symbol_at = cyc;
    symbol_index_at = 4'd7;
    @(negedge clk);
    check(!cfg_bus.boundary, "no boundary on a data symbol");
    check(cfg_bus.cur == '0 && commit_bus.apply == 1'b0, "no roll on a data symbol");
  endtask

  // Commit a table and apply it at a boundary
  task automatic commit_and_apply(input dn_slot_cfg_t t, input int extra_cycles, input string what);
    expect_t e;
    int accept_cycle;
    logic [1:0] resp;
    e = table_expect(t);
    write_table(t);
    commit(accept_cycle, resp);
    check(resp == AXI_OKAY, $sformatf("%s: commit response", what));
    while (cyc < accept_cycle + VAL_CYCLES + extra_cycles) begin
      @(negedge clk);
    end
    check(done_cycle == accept_cycle + VAL_CYCLES - 1, $sformatf(
          "%s: validation ended in cycle %0d, commit accepted in %0d",
          what,
          done_cycle + 1,
          accept_cycle
          ));
    check_result(e, what);
    if (e.code == 0) begin
      check(commit_bus.pending, $sformatf("%s: commit not pending", what));
      boundary_check(1'b1, t, e.drv, what);
    end else begin
      check(!commit_bus.pending, $sformatf("%s: rejected commit pending", what));
      boundary_check(1'b0, t, e.drv, what);
    end
  endtask

  // Scale a PRB position on a 100-PRB carrier to this build
  function automatic logic [PRB_W-1:0] prb(int position);
    return PRB_W'((NRB_MAX * 100 / 273) * position / 100);
  endfunction

  task automatic test_apply();
    dn_slot_cfg_t t;
    $display("[%0d] commit applied at the next boundary", cyc);
    t = table_reset();
    t.nrb = PRB_W'(NRB_MAX * 100 / 273);
    t.budget = 16'd9000;
    t.det_floor = 24'h12345;
    t.out_shift = 5'd9;
    t.alloc[0] = mmse_alloc(1'b1, 4'd2, 2'd1, 9'd0, prb(40), 32'h1000, 32'hFFFF_FFFF);
    t.alloc[3] = mmse_alloc(1'b1, LAYER_W'(NLAYER), 2'd0, prb(40), prb(50), 32'h2000,
                            32'h0000_FFFF);
    t.alloc[5] = mmse_alloc(1'b0, 4'd15, 2'd3, 9'd0, 9'd0, 32'h3000, 32'h0);
    t.alloc[9] = mmse_alloc(1'b1, 4'd2, 2'd2, prb(90), t.nrb - prb(90), 32'h4000, 32'h0000_000F);
    check(table_expect(t).code == 0, "first commit table has a fault");
    commit_and_apply(t, 0, "first commit");
    check_active_regs(t, "first commit");

    // No commit: previous takes active and nothing else moves
    boundary_check(1'b0, t, model_active_drv, "boundary without commit");
    check_active_regs(t, "boundary without commit");
    read_expect(REG_SLOT_STATUS, {15'd0, 1'b1, slot_counter, 4'd0, model_epoch}, "SLOT_STATUS");
    read_expect(REG_COMMIT_STATUS, 32'h0001_0000, "COMMIT_STATUS");
  endtask

  // Blocks that span allocations, worked out by hand
  task automatic test_blocks();
    dn_slot_cfg_t t;
    expect_t e;
    logic [NRB_LIMIT-1:0] block_last;
    if (NRB_MAX < 125 || NLAYER < 8) begin
      $display("[%0d] blocks across allocations: not run, the case needs 125 PRBs and 8 layers",
               cyc);
      return;
    end
    $display("[%0d] blocks across allocations", cyc);
    t = table_reset();
    t.alloc[0] = mmse_alloc(1'b1, 4'd2, 2'd0, 9'd0, 9'd20, 32'h1, 32'h3);
    t.alloc[1] = mmse_alloc(1'b0, 4'd8, 2'd0, 9'd200, 9'd10, 32'h0, 32'h0);
    t.alloc[2] = mmse_alloc(1'b1, 4'd1, 2'd0, 9'd20, 9'd20, 32'h2, 32'h1);
    t.alloc[3] = mmse_alloc(1'b1, 4'd8, 2'd1, 9'd40, 9'd75, 32'h3, 32'hFF);
    t.alloc[4] = mmse_alloc(1'b1, 4'd3, 2'd2, 9'd115, 9'd9, 32'h4, 32'h7);
    t.alloc[5] = mmse_alloc(1'b1, 4'd4, 2'd0, 9'd124, 9'd1, 32'h5, 32'hF0);
    block_last = '0;
    block_last[31] = 1'b1;
    block_last[39] = 1'b1;
    block_last[71] = 1'b1;
    block_last[77] = 1'b1;
    block_last[81] = 1'b1;
    e = table_expect(t);
    check(e.code == 0 && e.drv.gran_total == 82 && e.drv.block_last == block_last,
          "reference blocks differ from the hand count");
    check(
        e.drv.alloc[2].gran_base == 20 && e.drv.alloc[3].gran_base == 40 &&
              e.drv.alloc[3].gran_count == 38 && e.drv.alloc[4].gran_base == 78 &&
              e.drv.alloc[4].gran_count == 3 && e.drv.alloc[5].gran_base == 81 &&
              e.drv.alloc[1] == '0 && e.drv.alloc[3].psize == PSIZE_8,
        "reference granule list differs from the hand count");
    commit_and_apply(t, 2, "blocks across allocations");
  endtask

  // Exact placement of a boundary relative to the commit write
  task automatic commit_with_boundary(input dn_slot_cfg_t t, input int boundary_offset,
                                      input string what);
    expect_t e;
    int accept_cycle;
    int applies_before;
    e = table_expect(t);
    check(e.code == 0, $sformatf("%s: generated table has fault %0d", what, e.code));
    write_table(t);
    applies_before = apply_count;

    // Drive the commit write and the boundary strobe from one timeline
    @(negedge clk);
    accept_cycle = cyc;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = REG_COMMIT;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h1;
    s_axil_wstrb = 4'hF;
    slot_counter = slot_counter + 1'b1;
    next_slot = slot_counter;
    boundary_at = accept_cycle + boundary_offset;
    #1;
    check(s_axil_awready && s_axil_wready, $sformatf("%s: commit not accepted at once", what));
    if (boundary_offset == 0) begin
      check(commit_bus.start && !commit_bus.apply, $sformatf("%s: start without apply", what));
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    check(s_axil_bvalid && s_axil_bresp == AXI_OKAY, $sformatf("%s: commit response", what));
    while (cyc <= boundary_at) begin
      @(negedge clk);
    end

    // A strobe from t + 40 on applies the commit, and an earlier one rolls only the slot
    model_previous = model_active;
    if (boundary_offset >= VAL_CYCLES) begin
      model_active = t;
      model_active_drv = e.drv;
      model_epoch = model_epoch + 1'b1;
      check(apply_count == applies_before + 1, $sformatf("%s: not applied", what));
    end else begin
      check(apply_count == applies_before, $sformatf("%s: applied too early", what));
    end
    check(
        cfg_bus.active == model_active && cfg_bus.previous == model_previous &&
              cfg_bus.active_drv == model_active_drv,
        $sformatf("%s: tables after the boundary", what));
    check(cfg_bus.cur == {1'b1, slot_counter, model_epoch} && active_epoch == model_epoch,
          $sformatf("%s: context after the boundary", what));
    if (boundary_offset < VAL_CYCLES) begin
      while (cyc < accept_cycle + VAL_CYCLES) begin
        @(negedge clk);
      end
      check(commit_bus.pending, $sformatf("%s: not pending in cycle t + 40", what));
      wait_cycles($urandom % 3);
      boundary_check(1'b1, t, e.drv, what);
    end
  endtask

  task automatic test_boundary_timing();
    $display("[%0d] boundary on, before and after the commit cycle", cyc);
    commit_with_boundary(table_random(), 0, "commit on the boundary cycle");
    commit_with_boundary(table_random(), 1, "commit one cycle before the boundary");
    commit_with_boundary(table_random(), VAL_CYCLES - 1, "boundary in the last validation cycle");
    commit_with_boundary(table_random(), VAL_CYCLES, "boundary in the first pending cycle");
    commit_with_boundary(table_random(), VAL_CYCLES + 1, "boundary one cycle into pending");
    check_active_regs(model_active, "after deferred commits");
  endtask

  // One table per rejection code, with its allocation index
  task automatic test_rejections();
    dn_slot_cfg_t good;
    dn_slot_cfg_t t;
    expect_t e;
    logic [31:0] status;
    logic [1:0] resp;
    $display("[%0d] rejection codes", cyc);
    good = table_reset();
    good.nrb = PRB_W'(NRB_MAX - 1);
    good.alloc[1] = mmse_alloc(1'b1, 4'd2, 2'd0, 9'd2, 9'd4, 32'h1, 32'h0000_00C0);
    good.alloc[4] = mmse_alloc(1'b1, 4'd1, 2'd1, 9'd6, 9'd4, 32'h2, 32'(1) << (NANT - 1));
    good.alloc[7] = mmse_alloc(1'b1, LAYER_W'(NLAYER), 2'd2, 9'd12, good.nrb - 9'd12, 32'h3,
                               32'hFFFF_FFFF);
    check(table_expect(good).code == 0, "rejection base table has a fault");
    for (int r = 0; r < REJECTION_CASES; r++) begin
      int expected_code;
      int expected_index;
      int before_rejected;
      t = good;
      expected_index = 7;
      case (r)
        0: begin
          t.nrb = 0;
          expected_code = 1;
          expected_index = 0;
        end
        1: begin
          t.nrb = 9'(NRB_MAX + 1);
          expected_code = 1;
          expected_index = 0;
        end
        2: begin
          t.budget = 0;
          expected_code = 1;
          expected_index = 0;
        end
        3: begin
          t.det_floor = 0;
          expected_code = 1;
          expected_index = 0;
        end
        4: begin
          t.det_floor = 24'h80_0000;
          expected_code = 1;
          expected_index = 0;
        end
        5: begin
          t.alloc[7].layers = 0;
          expected_code = 1;
        end
        6: begin
          t.alloc[7].layers = 4'(NLAYER + 1);
          expected_code = 1;
        end
        7: begin
          t.alloc[7].gran = 2'd3;
          expected_code   = 1;
        end
        8: begin
          t.alloc[7].prb_count = 0;
          expected_code = 1;
        end
        9: begin
          t.alloc[7].prb_count = good.nrb - 9'd11;
          expected_code = 2;
        end
        10: begin
          t.alloc[4].ant_mask = 32'h0;
          t.alloc[4].layers = 4'd1;
          expected_code = 3;
          expected_index = 4;
        end
        11: begin
          t.alloc[7].ant_mask = (32'(1) << (NLAYER - 1)) - 1;
          expected_code = 3;
        end
        12: begin
          t.alloc[7].prb_start = 9'd8;
          t.alloc[7].prb_count = 9'd4;
          expected_code = 4;
        end
        13: begin
          t.alloc[1].prb_start = 9'd12;
          expected_code = 4;
        end
        14: begin
          t.alloc[2] = mmse_alloc(1'b1, 4'd2, 2'd0, 9'd5, 9'd1, 32'h0, 32'h3);
          expected_code = 4;
          expected_index = 2;
        end
        15: begin
          t.alloc[7].prb_count = good.nrb;
          t.alloc[4].gran = 2'd3;
          expected_code = 1;
          expected_index = 4;
        end
        16: begin
          t.alloc[0] = mmse_alloc(1'b0, 4'd0, 2'd3, 9'd500, 9'd0, 32'h0, 32'h0);
          t.alloc[15] = mmse_alloc(1'b1, 4'd1, 2'd0, 9'd0, 9'd1, 32'h0, 32'h1);
          expected_code = 0;
          expected_index = 0;
        end
        default: begin
          t.alloc[15] = mmse_alloc(1'b1, 4'd2, 2'd0, good.nrb - 9'd1, 9'd2, 32'h0, 32'h3);
          expected_code = 2;
          expected_index = 15;
        end
      endcase
      e = table_expect(t);
      check(e.code == expected_code && e.index == expected_index, $sformatf(
            "reference model disagrees with case %0d: %0d/%0d", r, e.code, e.index));
      before_rejected = ev_rejected_count;
      commit_and_apply(t, $urandom % 4, $sformatf("rejection case %0d", r));
      axi_read(REG_COMMIT_STATUS, status, resp);
      check(resp == AXI_OKAY, "COMMIT_STATUS read response");
      if (expected_code != 0) begin
        check(status == {15'd0, 1'b1, 4'd0, 4'(expected_index), 4'(expected_code), 4'd0}, $sformatf(
              "case %0d: COMMIT_STATUS 0x%08h, code %0d index %0d",
              r,
              status,
              expected_code,
              expected_index
              ));
        check(ev_rejected_count == before_rejected + 1, $sformatf("case %0d: reject event", r));
        check_active_regs(model_active, $sformatf("case %0d: active kept", r));
      end else begin
        check(status[7:4] == 0 && status[16] && status[1:0] == 0, $sformatf(
              "case %0d: clean status 0x%08h", r, status));
      end
    end
  endtask


  // A shadow write in every cycle of the lock window
  task automatic lock_probe(input dn_slot_cfg_t t, input int write_offset, input int pend_cycles,
                            input bit probe_commit, output logic [1:0] resp, output bit table_kept);
    expect_t e;
    int accept_cycle;
    logic [1:0] commit_resp;
    int locked_before;
    dn_slot_cfg_t applied;
    e = table_expect(t);
    write_table(t);
    locked_before = ev_locked_count;
    commit(accept_cycle, commit_resp);
    check(commit_resp == AXI_OKAY, $sformatf("offset %0d: commit refused", write_offset));
    applied = t;
    if (e.code == 0) begin
      slot_counter = slot_counter + 1'b1;
      next_slot = slot_counter;
      boundary_at = accept_cycle + VAL_CYCLES + pend_cycles;
    end

    // Place the probe write at its exact cycle
    while (cyc < accept_cycle + write_offset) begin
      @(negedge clk);
    end
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = probe_commit ? REG_COMMIT : 12'h104;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = probe_commit ? 32'h1 : 32'h0000_01AB;
    s_axil_wstrb   = 4'hF;
    #1;
    check(s_axil_awready && s_axil_wready && cyc == accept_cycle + write_offset, $sformatf(
          "probe at offset %0d not accepted in its cycle", write_offset));
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    resp = s_axil_bresp;
    if (resp == AXI_OKAY && !probe_commit) begin
      applied.alloc[0].prb_count = 9'h1AB;
    end
    wait_cycles(2);
    check(ev_locked_count == locked_before + int'(resp == AXI_SLVERR && !probe_commit), $sformatf(
          "offset %0d: locked count", write_offset));
    if (e.code == 0) begin
      while (cyc <= boundary_at) begin
        @(negedge clk);
      end
      model_previous = model_active;
      model_active = t;
      model_active_drv = e.drv;
      model_epoch = model_epoch + 1'b1;
    end else begin
      while (cyc < accept_cycle + VAL_CYCLES + 1) begin
        @(negedge clk);
      end
    end
    table_kept = (cfg_bus.active == model_active) && (cfg_bus.active_drv == model_active_drv) &&
        (active_epoch == model_epoch) && (commit_bus.shadow == applied);
  endtask

  function automatic bit lock_offset_probed(int offset);
    return offset <= 8 || offset >= VAL_CYCLES - 8 || offset % 13 == 0;
  endfunction

  task automatic test_lock();
    dn_slot_cfg_t t;
    dn_slot_cfg_t bad;
    logic [1:0] resp;
    bit kept;
    int pend_cycles;
    $display("[%0d] shadow lock over the validation and pending windows", cyc);
    t = table_reset();
    t.nrb = PRB_W'(NRB_MAX < 60 ? NRB_MAX : 60);
    t.alloc[0] = mmse_alloc(1'b1, 4'd2, 2'd1, 9'd0, t.nrb / 3, 32'h10, 32'h3);
    t.alloc[1] = mmse_alloc(
        1'b1,
        LAYER_W'(NLAYER < 6 ? NLAYER : 6),
        2'd0,
        t.nrb / 3,
        t.nrb - t.nrb / 3,
        32'h20,
        32'h3F
    );
    check(table_expect(t).code == 0, "lock test table has a fault");
    pend_cycles = 6;

    // Apply at cycle t + VAL_CYCLES + pend_cycles, so the window is offsets 1 to
    // VAL_CYCLES + pend_cycles. Probe its ends in every cycle and its middle sparsely.
    for (int offset = 1; offset <= VAL_CYCLES + pend_cycles + 1; offset++) begin
      if (!lock_offset_probed(offset)) continue;
      t.alloc[1].noise_var = 32'(offset);
      lock_probe(t, offset, pend_cycles, 1'b0, resp, kept);
      if (offset <= VAL_CYCLES + pend_cycles) begin
        check(resp == AXI_SLVERR, $sformatf("shadow write at offset %0d accepted", offset));
      end else begin
        check(resp == AXI_OKAY, $sformatf("shadow write after apply refused (offset %0d)", offset));
      end
      check(kept, $sformatf("offset %0d: applied table differs from the validated one", offset));
    end

    // Rejected commit: locked to offset VAL_CYCLES - 1, open from offset VAL_CYCLES
    bad = t;
    bad.alloc[1].prb_start = 9'd1;
    for (int offset = 1; offset <= VAL_CYCLES; offset++) begin
      if (!lock_offset_probed(offset)) continue;
      lock_probe(bad, offset, 0, 1'b0, resp, kept);
      if (offset < VAL_CYCLES) begin
        check(resp == AXI_SLVERR, $sformatf(
              "shadow write at offset %0d of a reject accepted", offset));
      end else begin
        check(resp == AXI_OKAY, "shadow write in the first cycle after a reject refused");
      end
      check(kept, $sformatf("reject offset %0d: active table changed", offset));
    end

    // A second commit write while validating or pending is refused and not counted
    foreach (commit_probe_offset[k]) begin
      lock_probe(t, commit_probe_offset[k], pend_cycles, 1'b1, resp, kept);
      check(resp == AXI_SLVERR, $sformatf(
            "commit write at offset %0d accepted", commit_probe_offset[k]));
      check(kept, $sformatf("commit probe at offset %0d: apply disturbed", commit_probe_offset[k]));
    end

    // A commit write with bit 0 clear starts nothing
    write_expect(REG_COMMIT, 32'hFFFF_FFFE, AXI_OKAY, "commit write with bit 0 clear");
    check(!commit_bus.pending, "commit write with bit 0 clear started a commit");
    // The index of the last rejection (allocation 1) outlives the clean commits after it
    read_expect(REG_COMMIT_STATUS, {15'd0, 1'b1, 4'd0, 4'd1, 4'd0, 4'd0}, "still idle");
  endtask

  // Epoch over 17 commits
  task automatic test_epoch_wrap();
    dn_slot_cfg_t t;
    $display("[%0d] epoch increment and wrap", cyc);
    for (int n = 0; n < 17; n++) begin
      logic [EPOCH_W-1:0] old_value;
      t = table_random();
      old_value = active_epoch;
      commit_and_apply(t, $urandom % 5, $sformatf("epoch commit %0d", n));
      check(active_epoch == old_value + 1'b1, $sformatf(
            "epoch %0d after %0d", active_epoch, old_value));
    end
  endtask

  // Check one allocation's covariance count and base in the active derived values
  function automatic bit cov_drv_is(int a, int count, int base);
    return int'(cfg_bus.active_drv.alloc[a].cov_count) == count &&
        int'(cfg_bus.active_drv.alloc[a].cov_base) == base;
  endfunction

  // IRC fields and the covariance list, worked out by hand
  task automatic test_irc();
    dn_slot_cfg_t t;
    dn_slot_cfg_t bad;
    expect_t e;
    logic [AXIL_ADDR_W-1:0] ctrl_addr;
    $display("[%0d] IRC fields and covariance groups", cyc);

    // Write every CTRL bit and read back only the defined fields
    ctrl_addr = REG_SH_DESC_BASE + AXIL_ADDR_W'(16 * 5);
    write_expect(ctrl_addr, 32'hFFFF_FFFF, AXI_OKAY, "CTRL of allocation 5");
    read_expect(ctrl_addr, 32'h01FF_37F1, "CTRL reserved bits");
    for (int code = 0; code < 4; code++) begin
      write_expect(ctrl_addr, 32'h0000_0400 | (32'(code) << 12), AXI_OKAY, "CTRL with IRC");
      read_expect(ctrl_addr, 32'h0000_0400 | (32'(code) << 12), $sformatf("COV_GROUP %0d", code));
      check(commit_bus.shadow.alloc[5].irc && commit_bus.shadow.alloc[5].cov_group == COVG_W'(code)
            && commit_bus.shadow.alloc[5].gran == '0, $sformatf(
            "shadow IRC and COV_GROUP %0d", code));
    end
    write_expect(ctrl_addr, 32'h0000_3000, AXI_OKAY, "CTRL with IRC clear");
    check(!commit_bus.shadow.alloc[5].irc && commit_bus.shadow.alloc[5].cov_group == COV_32PRB,
          "COV_GROUP kept with IRC clear");

    // Groups of 8 and 4 and 32 PRBs, an MMSE allocation and a disabled IRC allocation
    t = table_reset();
    t.nrb = 9'd25;
    t.budget = 16'hFFFF;
    t.alloc[1] = irc_alloc(mmse_alloc(1'b1, 4'd2, 2'd1, 9'd0, 9'd10, 32'h100, 32'h3), COV_8PRB);
    t.alloc[2] = mmse_alloc(1'b1, 4'd1, 2'd0, 9'd10, 9'd3, 32'h200, 32'h1);
    t.alloc[2].cov_group = COV_32PRB;
    t.alloc[4] = irc_alloc(mmse_alloc(1'b0, 4'd2, 2'd0, 9'd0, 9'd25, 32'h300, 32'h3), COV_4PRB);
    t.alloc[6] = irc_alloc(mmse_alloc(1'b1, 4'd2, 2'd2, 9'd13, 9'd9, 32'h400, 32'h3), COV_4PRB);
    t.alloc[9] = irc_alloc(mmse_alloc(1'b1, 4'd1, 2'd0, 9'd22, 9'd3, 32'h500, 32'h1), COV_32PRB);
    e = table_expect(t);
    check(e.code == 0 && e.drv.cov_total == 6 && e.drv.alloc[1].cov_count == 2 &&
              e.drv.alloc[1].cov_base == 0 && e.drv.alloc[2].cov_count == 0 &&
              e.drv.alloc[2].cov_base == 2 && e.drv.alloc[4] == '0 &&
              e.drv.alloc[6].cov_count == 3 && e.drv.alloc[6].cov_base == 2 &&
              e.drv.alloc[9].cov_count == 1 && e.drv.alloc[9].cov_base == 5,
          "reference covariance list differs from the hand count");
    commit_and_apply(t, 0, "IRC allocations");
    check(int'(cfg_bus.active_drv.cov_total) == 6 && cov_drv_is(1, 2, 0) && cov_drv_is(2, 0, 2) &&
              cov_drv_is(4, 0, 0) && cov_drv_is(6, 3, 2) && cov_drv_is(9, 1, 5) &&
              cov_drv_is(0, 0, 0) && cov_drv_is(15, 0, 0),
          "active covariance counts and bases differ from the hand count");
    check(cfg_bus.active.alloc[6].irc && cfg_bus.active.alloc[6].cov_group == COV_4PRB &&
              cfg_bus.active.alloc[9].cov_group == COV_32PRB && !cfg_bus.active.alloc[2].irc,
          "active IRC fields");
    check_active_regs(t, "IRC allocations");

    // The granule list is that of the same table without IRC
    bad = t;
    for (int a = 0; a < NALLOC; a++) bad.alloc[a].irc = 1'b0;
    check(int'(cfg_bus.active_drv.gran_total) == 5 + 3 + 3 + 3 &&
              cfg_bus.active_drv.block_last == table_expect(bad).drv.block_last,
          "granule list of an IRC table");
    commit_and_apply(bad, 0, "IRC cleared");
    check(cfg_bus.active_drv.cov_total == '0 && cov_drv_is(1, 0, 0) && cov_drv_is(6, 0, 0),
          "no covariance groups with IRC cleared");

    // An IRC allocation is rejected as an MMSE one is
    bad = t;
    bad.alloc[9].prb_start = 9'd21;
    e = table_expect(bad);
    check(e.code == 4 && e.index == 9, "reference overlap of IRC allocations");
    commit_and_apply(bad, 0, "IRC allocations overlap");
    bad = t;
    bad.alloc[6].prb_count = 9'd13;
    e = table_expect(bad);
    check(e.code == 2 && e.index == 6, "reference PRB range of an IRC allocation");
    commit_and_apply(bad, 0, "IRC allocation past the carrier");
    bad = t;
    bad.alloc[1].layers = 4'd0;
    e = table_expect(bad);
    check(e.code == 1 && e.index == 1, "reference illegal layers of an IRC allocation");
    commit_and_apply(bad, 0, "IRC allocation with no layer");
    bad = t;
    bad.alloc[6].ant_mask = 32'h0000_0001;
    e = table_expect(bad);
    check(e.code == 3 && e.index == 6, "reference antennas of an IRC allocation");
    commit_and_apply(bad, 0, "IRC allocation with too few antennas");
    check(int'(cfg_bus.active_drv.cov_total) == 0, "rejections keep the active derived values");

    // Fifteen 1-PRB allocations and the rest of the carrier in 4-PRB groups reach the most
    // covariance groups a slot can hold
    t = table_reset();
    t.budget = 16'hFFFF;
    for (int a = 0; a < NALLOC; a++) begin
      logic [PRB_W-1:0] count = PRB_W'((a == NALLOC - 1) ? NRB_MAX - (NALLOC - 1) : 1);
      t.alloc[a] = irc_alloc(
          mmse_alloc(1'b1, 4'd1, 2'd0, PRB_W'(a), count, 32'(a), 32'h1), COV_4PRB);
    end
    e = table_expect(t);
    check(e.code == 0 && int'(e.drv.cov_total) == cov_groups_max(NRB_MAX), $sformatf(
          "reference gives %0d groups, the most is %0d", e.drv.cov_total, cov_groups_max(NRB_MAX)));
    commit_and_apply(t, 0, "longest covariance list");
    check(int'(cfg_bus.active_drv.cov_total) == cov_groups_max(NRB_MAX) &&
              cov_drv_is(NALLOC - 1, (NRB_MAX - NALLOC + 4) / 4, NALLOC - 1),
          $sformatf("longest covariance list gives %0d groups", cfg_bus.active_drv.cov_total));
  endtask

  // Derived values of random tables
  task automatic test_derived();
    dn_slot_cfg_t t;
    expect_t e;
    int blocks = 0;
    $display("[%0d] derived values of %0d random tables", cyc, RANDOM_TABLES);
    for (int n = 0; n < RANDOM_TABLES; n++) begin
      t = table_random();

      // Every fifth table carries one fault
      if (n % 5 == 4) begin
        int a = $urandom % NALLOC;
        t.alloc[a].enable = 1'b1;
        t.alloc[a].prb_start = PRB_W'($urandom % t.nrb);
        t.alloc[a].prb_count = PRB_W'($urandom_range(1, 40));
        t.alloc[a].layers = LAYER_W'($urandom_range(1, 9));
        t.alloc[a].ant_mask = $urandom;
      end
      // Every third table gets a budget near its own estimate
      if (n % 3 == 1) begin
        int over_index;
        int estimate = int'(spec_estimate(t, over_index));
        if (over_index >= 0) $display("random table %0d over its reset budget", n);
        t.budget = 16'($urandom_range(estimate / 2, estimate + 8));
        if (t.budget == 0) t.budget = 16'd1;
      end
      e = table_expect(t);
      for (int p = 0; p < NRB_LIMIT; p++) blocks += int'(e.drv.block_last[p]);
      commit_and_apply(t, $urandom % 3, $sformatf("random table %0d (code %0d)", n, e.code));
    end
    $display("[%0d] %0d blocks checked, %0d validations so far, %0d over the budget", cyc, blocks,
             validations, over_budget);
  endtask

  // Result code, allocation index and estimate after a validation
  task automatic check_result(input expect_t e, input string what);
    logic [31:0] data;
    logic [1:0] resp;
    axi_read(REG_COMMIT_STATUS, data, resp);
    check(resp == AXI_OKAY && data[16] && int'(data[7:4]) == e.code &&
          (e.code == 0 || int'(data[11:8]) == e.index), $sformatf(
          "%s: COMMIT_STATUS 0x%08h, expected code %0d index %0d", what, data, e.code, e.index));
    axi_read(REG_ESTIMATE, data, resp);
    check(resp == AXI_OKAY && int'(data) == model_estimate, $sformatf(
          "%s: ESTIMATE %0d, expected %0d", what, data, model_estimate));
  endtask

  // Commit a table, wait for its result and check it without a boundary
  task automatic commit_and_wait(input dn_slot_cfg_t t, input string what);
    int accept_cycle;
    logic [1:0] resp;
    write_table(t);
    commit(accept_cycle, resp);
    check(resp == AXI_OKAY, $sformatf("%s: commit response", what));
    while (cyc < accept_cycle + VAL_CYCLES) begin
      @(negedge clk);
    end
    check_result(table_expect(t), what);
  endtask

  // Cycle estimate, budget check and the ESTIMATE register. Some steps need only the estimate
  // and not the allocation that the reference reports with it.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic test_estimate();
    dn_slot_cfg_t t;
    dn_slot_cfg_t bad;
    expect_t e;
    int over_index;
    int whole;
    int part;
    $display("[%0d] cycle estimate and budget", cyc);

    // One allocation over the whole carrier
    t = table_reset();
    t.budget = 16'hFFFF;
    t.alloc[2] = mmse_alloc(1'b1, LAYER_W'(NLAYER), 2'd1, 9'd0, PRB_W'(NRB_MAX), 32'h100,
                            32'hFFFF_FFFF);
    whole = int'(spec_estimate(t, over_index));
    $display("[%0d] %0d layers over %0d PRBs at 2 PRBs per granule: estimate %0d", cyc, NLAYER,
             NRB_MAX, whole);
    commit_and_apply(t, 0, "whole carrier within the budget");

    // Match the worked example of the specification at full size
    if (NANT == 32 && NLAYER == 8 && NRB_MAX == 273 && EQ_ANT_PER_CYCLE == 16 && GRAM_MACS == 32 &&
        FILT_MACS == 64 && INV_II == 1) begin
      bad = t;
      bad.alloc[2].layers = LAYER_W'(1);
      part = int'(spec_estimate(bad, over_index));
      $display("[%0d] worked example: estimate %0d at 8 layers, %0d at 1 layer", cyc, whole, part);
      check(whole == 7506, $sformatf("worked example at 8 layers: estimate %0d, expected 7506",
                                     whole));
      check(part == 5276, $sformatf("worked example at 1 layer: estimate %0d, expected 5276", part));
      commit_and_apply(bad, 0, "worked example at 1 layer");
    end

    // The same table passes at a budget equal to its estimate and fails one cycle below
    t.budget = 16'(whole);
    commit_and_apply(t, 1, "budget equal to the estimate");
    t.budget = 16'(whole - 1);
    e = table_expect(t);
    check(e.code == 5 && e.index == 2, "reference rejects one cycle below the estimate");
    commit_and_apply(t, 0, "budget one cycle below the estimate");
    check_active_regs(model_active, "active table kept after an over-budget rejection");

    // The running estimate first exceeds the budget at a middle allocation
    t = table_reset();
    t.budget = 16'hFFFF;
    t.alloc[0] = mmse_alloc(1'b1, 4'd1, 2'd0, 9'd0, PRB_W'(NRB_MAX / 3), 32'h10, 32'hFFFF_FFFF);
    t.alloc[5] = mmse_alloc(
        1'b1, LAYER_W'(NLAYER), 2'd0, PRB_W'(NRB_MAX / 3), PRB_W'(NRB_MAX / 3), 32'h20, 32'hFFFF_FFFF
    );
    t.alloc[9] = mmse_alloc(
        1'b1, 4'd2, 2'd0, PRB_W'(2 * (NRB_MAX / 3)), PRB_W'(NRB_MAX / 3), 32'h30, 32'hFFFF_FFFF
    );
    whole = int'(spec_estimate(t, over_index));
    bad = t;
    bad.alloc[9].enable = 1'b0;
    part = int'(spec_estimate(bad, over_index));
    bad.alloc[5].enable = 1'b0;
    t.budget = 16'((int'(spec_estimate(bad, over_index)) + part) / 2);
    e = table_expect(t);
    $display("[%0d] three allocations: estimate %0d, budget %0d, rejected at allocation %0d", cyc,
             whole, t.budget, e.index);
    // At two layers or fewer every granule has P = 2 and blocks run across the allocations
    check(e.code == 5 && (NLAYER <= 2 || e.index == 5), "reference rejects at the middle allocation");
    commit_and_apply(t, 0, "over the budget at the middle allocation");

    // A rejection before the budget check leaves ESTIMATE alone
    bad = t;
    bad.budget = 16'hFFFF;
    bad.alloc[9].prb_count = PRB_W'(NRB_MAX);
    e = table_expect(bad);
    check(e.code == 2 && !e.estimated, "reference stops at the PRB range");
    commit_and_apply(bad, 0, "PRB range fault keeps the estimate");

    // No enabled allocation
    t = table_reset();
    commit_and_apply(t, 0, "empty table estimates zero");
    check(model_estimate == 0, "empty table estimate");

    // Tables with the most blocks end within the validation time
    for (int k = 0; k < 4; k++) begin
      t = table_reset();
      t.budget = 16'hFFFF;
      for (int a = 0; a < NALLOC; a++) begin
        int count = (a == NALLOC - 1) ? NRB_MAX - (NALLOC - 1) * (k + 1) : k + 1;
        t.alloc[a] = mmse_alloc(
            1'b1,
            (a % 2 == 0) ? LAYER_W'(NLAYER) : 4'd1,
            2'd0,
            PRB_W'(a * (k + 1)),
            PRB_W'(count),
            32'(a),
            32'hFFFF_FFFF
        );
      end
      if (NRB_MAX <= (NALLOC - 1) * (k + 1)) begin
        continue;
      end
      commit_and_apply(t, 0, $sformatf("alternating layers, %0d PRBs each", k + 1));
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // Antenna masks follow the table and are checked against the layer count
  task automatic test_masks();
    dn_slot_cfg_t t;
    dn_slot_cfg_t next;
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] above;
    $display("[%0d] antenna masks", cyc);
    above = (NANT >= 32) ? 32'h0 : (32'hFFFF_FFFF << NANT);
    t = table_reset();
    t.budget = 16'hFFFF;
    t.alloc[3] = mmse_alloc(1'b1, 4'd2, 2'd1, 9'd0, 9'd4, 32'h40, 32'h0000_0003);
    commit_and_apply(t, 0, "two antennas for two layers");

    // A new mask stays in the shadow copy until the boundary that applies it
    next = t;
    next.alloc[3].ant_mask = 32'h0000_000C;
    write_table(next);
    axi_read(12'h200 + 12'(16 * 3 + 12), data, resp);
    check(data == 32'h0000_0003, $sformatf("old mask 0x%08h still active after the shadow write",
                                          data));
    commit_and_apply(next, 2, "mask change applied at the boundary");
    axi_read(12'h200 + 12'(16 * 3 + 12), data, resp);
    check(resp == AXI_OKAY && data == 32'h0000_000C, $sformatf("new mask 0x%08h active", data));

    // Fewer enabled antennas than layers
    t = next;
    t.alloc[3].ant_mask = 32'h0000_0010 | above;
    check(table_expect(t).code == 3, "reference rejects one antenna for two layers");
    commit_and_apply(t, 0, "one antenna below NANT for two layers");
    t.alloc[3].ant_mask = 32'h0;
    t.alloc[3].layers = 4'd1;
    commit_and_apply(t, 0, "no antenna for one layer");
    t.alloc[3].ant_mask = 32'h0000_0001;
    t.alloc[3].layers = LAYER_W'(NLAYER);
    t.alloc[6] = mmse_alloc(1'b1, 4'd1, 2'd0, 9'd8, 9'd2, 32'h50, 32'h0);
    commit_and_apply(t, 0, "first allocation with too few antennas is reported");
    check_active_regs(model_active, "mask rejections keep the active table");
  endtask

  // Read and write of one register accepted together
  task automatic test_same_cycle();
    logic [31:0] rdata;
    $display("[%0d] read and write in the same cycle", cyc);
    foreach (same_cycle_addr[k]) begin
      logic [31:0] old_word;
      logic [ 1:0] resp;
      write_expect(same_cycle_addr[k], 32'h0000_1111, AXI_OKAY, "value before");
      axi_read(same_cycle_addr[k], old_word, resp);
      check(resp == AXI_OKAY, "read before the simultaneous access");
      @(negedge clk);
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = same_cycle_addr[k];
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'h0000_0022;
      s_axil_wstrb   = 4'hF;
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = same_cycle_addr[k];
      #1;
      check(s_axil_awready && s_axil_wready && s_axil_arready, "simultaneous access accepted");
      @(negedge clk);
      s_axil_awvalid = 1'b0;
      s_axil_wvalid = 1'b0;
      s_axil_arvalid = 1'b0;
      rdata = s_axil_rdata;
      check(s_axil_rvalid && s_axil_bvalid && s_axil_bresp == AXI_OKAY, "simultaneous responses");
      check(rdata == old_word && old_word == 32'h1111, $sformatf(
            "read 0x%03h returned 0x%08h, old 0x%08h", same_cycle_addr[k], rdata, old_word));
      read_expect(same_cycle_addr[k], 32'h22, "value after the simultaneous write");
    end
    write_expect(REG_INTAKE_LEAD, 2048, AXI_OKAY, "restore");

    // Address before data, data before address, and a held response
    begin
      logic [1:0] resp;
      axi_write(REG_IRQ_ENABLE, 32'h11, 4'hF, resp, 0, 3);
      check(resp == AXI_OKAY, "address before data response");
      read_expect(REG_IRQ_ENABLE, 32'h11, "address before data");
      axi_write(REG_IRQ_ENABLE, 32'h22, 4'hF, resp, 4, 0);
      check(resp == AXI_OKAY, "data before address response");
      read_expect(REG_IRQ_ENABLE, 32'h22, "data before address");
      s_axil_bready = 1'b0;
      axi_write(REG_IRQ_ENABLE, 32'h33, 4'hF, resp);
      wait_cycles(3);
      check(s_axil_bvalid && !s_axil_awready && !s_axil_wready, "response held, no new write");

      // Offer the next write while the response is held, then release the response
      fork
        begin
          logic [1:0] next_resp;
          axi_write(REG_INTAKE_LEAD, 32'h0000_0123, 4'hF, next_resp);
          check(next_resp == AXI_OKAY, "write offered under a held response");
        end
        begin
          wait_cycles(4);
          s_axil_bready = 1'b1;
        end
      join
      wait_cycles(1);
      read_expect(REG_IRQ_ENABLE, 32'h33, "write before the held response");
      read_expect(REG_INTAKE_LEAD, 32'h123, "write offered under the held response");
      write_expect(REG_INTAKE_LEAD, 2048, AXI_OKAY, "restore");
      write_expect(REG_IRQ_ENABLE, 0, AXI_OKAY, "restore");
    end
  endtask


  // Reset under traffic, then an access in the first cycle after reset
  task automatic test_reset_traffic();
    dn_slot_cfg_t t;
    int accept_cycle;
    logic [1:0] resp;
    bit quiet;
    $display("[%0d] reset in mid-traffic", cyc);
    t = table_random();
    write_table(t);
    commit(accept_cycle, resp);
    check(resp == AXI_OKAY, "commit before reset");
    wait_cycles(VAL_CYCLES / 2);
    check(!commit_bus.pending && cyc < accept_cycle + VAL_CYCLES, "reset lands during validation");

    // Leave a write half-way and a read outstanding
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = REG_SH_NRB;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = REG_ID;
    s_axil_rready  = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    quiet = 1'b1;
    repeat (4) begin
      quiet &= !s_axil_awready && !s_axil_wready && !s_axil_arready;
      quiet &= !s_axil_bvalid && !s_axil_rvalid && !commit_bus.apply;
      @(negedge clk);
      #1;
      quiet &= !commit_bus.pending && !commit_bus.start;
    end
    check(quiet, "ready or valid while in reset");
    s_axil_awvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    model_reset();
    boundary_at = -1;

    // First cycle after reset
    rst_n = 1'b1;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = REG_IRQ_ENABLE;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h81;
    s_axil_wstrb = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = REG_ID;
    #1;
    check(s_axil_awready && s_axil_wready && s_axil_arready,
          "access in the first cycle after reset");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    check(s_axil_bvalid && s_axil_bresp == AXI_OKAY, "first write after reset");
    check(s_axil_rvalid && s_axil_rresp == AXI_OKAY && s_axil_rdata == ID_VALUE,
          "first read after reset");
    read_expect(REG_IRQ_ENABLE, 32'h81, "first write landed");
    write_expect(REG_IRQ_ENABLE, 0, AXI_OKAY, "restore");
    read_expect(REG_COMMIT_STATUS, 0, "COMMIT_STATUS after reset");
    read_expect(REG_SLOT_STATUS, 0, "SLOT_STATUS after reset");
    check(commit_bus.shadow == table_reset() && cfg_bus.active == table_reset(),
          "tables after reset");
    check(active_epoch == 0 && cfg_bus.cur == '0, "epoch and context after reset");

    // The block commits normally afterwards
    commit_and_apply(table_random(), 1, "commit after reset");
  endtask

  // Register header agrees with the package
  task automatic test_header();
    int bad = 0;
    $display("[%0d] register header", cyc);
    foreach (header_name[k]) begin
      int value = dn_c_regs_value(header_name[k]);
      if (value != header_value[k]) begin
        bad++;
        $display("header %s = 0x%0h, expected 0x%0h", header_name[k], value, header_value[k]);
      end
    end
    check(bad == 0, $sformatf("%0d header values differ", bad));
    check(dn_c_regs_value("NO_SUCH_NAME") == -1, "header lookup of an unknown name");
  endtask


  initial begin
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b1;
    irq_status_value = '0;
    boundary_at = -1;
    symbol_at = -1;
    symbol_index_at = '0;
    next_slot = '0;
    $display("[%0d] control plane test, NANT %0d NLAYER %0d NRB_MAX %0d", cyc, NANT, NLAYER,
             NRB_MAX);
    process::self().srandom(32'd20_515);
    model_reset();
    wait_cycles(4);
    rst_n = 1'b1;

    test_header();
    test_reset_values();
    test_unmapped();
    test_strobes();
    test_irq_and_counters();
    test_abort();
    test_apply();
    test_blocks();
    test_boundary_timing();
    test_rejections();
    test_lock();
    test_epoch_wrap();
    test_estimate();
    test_masks();
    test_irc();
    test_derived();
    test_same_cycle();
    test_reset_traffic();

    check(ev_applied_count == apply_count, $sformatf(
          "applied events %0d, applies %0d", ev_applied_count, apply_count));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "control plane test failed");
    end
    $finish;
  end

endmodule
