// Dunite-MMSE shared definitions

package dn_pkg;

  // Build limits
  localparam int NANT_LIMIT = 32;
  localparam int NLAYER_LIMIT = 8;
  localparam int NRB_LIMIT = 273;
  localparam int NALLOC = 16;
  localparam int GRAN_BLOCK = 32;

  // Stream geometry
  localparam int AXIS_IN_W = 512;
  localparam int AXIS_OUT_W = 256;
  localparam int BEAT_LANES = 16;
  localparam int SMP_W = 16;
  localparam int CPLX_W = 2 * SMP_W;
  localparam int SC_PER_PRB = 12;

  // Field widths
  localparam int SLOT_W = 8;
  localparam int SYM_W = 4;
  localparam int EPOCH_W = 4;
  localparam int ALLOC_W = 4;
  localparam int PRB_W = 9;
  localparam int GIDX_W = 9;
  localparam int SC_W = 12;
  localparam int LAYER_W = 4;
  localparam int BUDGET_W = 16;
  localparam int NOISE_W = 32;
  localparam int MASK_W = 32;
  localparam int FLOOR_W = 24;
  localparam int OSHIFT_W = 5;
  localparam int LEAD_W = 16;
  localparam int ESTIMATE_W = 20;
  localparam int COVG_W = 2;

  // Arithmetic formats
  localparam int MANT_W = 24;
  localparam int BEXP_W = 10;
  localparam int HEXP_W = 4;
  localparam int AEXP_W = 8;
  localparam int WGT_W = 18;
  localparam int WEXP_W = 8;
  localparam int SINR_W = 16;
  localparam int OUT_W = 16;
  localparam int RECIP_W = 25;

  // Covariance formats
  localparam int DEXP_W = 5;
  localparam int CSH_W = 8;
  localparam int QEXP_W = 10;
  localparam int UEXP_W = 10;
  localparam int RSQRT_W = 25;
  localparam int RSQRT_EXP_W = 5;
  localparam int LMANT_W = 24;
  localparam int VGEXP_W = 8;
  localparam int WHT_W = 16;
  localparam int QRING_DEPTH = 4;

  // Block exponent of an all-zero 2x2 block, so it never wins an alignment
  localparam logic signed [BEXP_W-1:0] BEXP_MIN = -(2 ** (BEXP_W - 1));
  localparam logic signed [BEXP_W-1:0] BEXP_MAX = 2 ** (BEXP_W - 1) - 1;

  // Commit validation takes exactly this many cycles after the commit write
  localparam int VAL_CYCLES = 320;

  // Reset values of the slot configuration
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = 16'd11880;
  localparam logic [FLOOR_W-1:0] FLOOR_RESET = 24'd16;
  localparam logic [OSHIFT_W-1:0] OSHIFT_RESET = 5'd12;
  localparam logic [LEAD_W-1:0] LEAD_RESET = 16'd2048;

  // Stream sideband widths
  localparam int SMP_TUSER_W = 16;
  localparam int EST_TUSER_W = 32;
  localparam int OUT_TUSER_W = 160;

  // Granularity codes
  typedef enum logic [1:0] {
    GRAN_1PRB = 2'd0,
    GRAN_2PRB = 2'd1,
    GRAN_4PRB = 2'd2,
    GRAN_ILLEGAL = 2'd3
  } dn_gran_e;

  // Padded matrix size codes
  typedef enum logic [1:0] {
    PSIZE_NONE = 2'd0,
    PSIZE_2 = 2'd1,
    PSIZE_4 = 2'd2,
    PSIZE_8 = 2'd3
  } dn_psize_e;

  // Commit validation result codes
  typedef enum logic [3:0] {
    VAL_OK = 4'd0,
    VAL_ILLEGAL_FIELD = 4'd1,
    VAL_PRB_RANGE = 4'd2,
    VAL_LAYERS_ANT = 4'd3,
    VAL_OVERLAP = 4'd4,
    VAL_OVER_BUDGET = 4'd5
  } dn_val_code_e;

  // Commit state as seen in COMMIT_STATUS
  typedef enum logic [1:0] {
    COMMIT_IDLE = 2'd0,
    COMMIT_VALIDATING = 2'd1,
    COMMIT_PENDING = 2'd2
  } dn_commit_state_e;

  // Bank states
  typedef enum logic [1:0] {
    BANK_FREE  = 2'd0,
    BANK_WRITE = 2'd1,
    BANK_READY = 2'd2,
    BANK_READ  = 2'd3
  } dn_bank_state_e;

  // RE and granule flag bits
  localparam int FLAG_W = 8;
  localparam int FLAG_NEAR_SINGULAR = 0;
  localparam int FLAG_EST_MISSING = 1;
  localparam int FLAG_EPOCH_MISMATCH = 2;
  localparam int FLAG_LATE = 3;
  localparam int FLAG_UNKNOWN_SLOT = 4;
  localparam int FLAG_ABORTED = 5;
  localparam int FLAG_TRUNCATED = 6;
  localparam int FLAG_COV_MISSING = 7;

  // Interrupt status bits
  localparam int IRQ_W = 9;
  localparam int IRQ_COMMIT_APPLIED = 0;
  localparam int IRQ_COMMIT_REJECTED = 1;
  localparam int IRQ_LATE = 2;
  localparam int IRQ_NEAR_SINGULAR = 3;
  localparam int IRQ_EST_ERROR = 4;
  localparam int IRQ_EPOCH_MISMATCH = 5;
  localparam int IRQ_SHADOW_LOCKED = 6;
  localparam int IRQ_UNKNOWN_SLOT = 7;
  localparam int IRQ_ABORT_DONE = 8;

  // Counter indices
  localparam int CTR_RE_OUT = 0;
  localparam int CTR_RE_UNCOVERED = 1;
  localparam int CTR_RE_LATE = 2;
  localparam int CTR_RE_EPOCH = 3;
  localparam int CTR_RE_UNKNOWN = 4;
  localparam int CTR_RE_MISSING = 5;
  localparam int CTR_GRAN_ACCEPTED = 6;
  localparam int CTR_GRAN_OLD = 7;
  localparam int CTR_GRAN_ORDER = 8;
  localparam int CTR_GRAN_MISSING = 9;
  localparam int CTR_GRAN_EPOCH = 10;
  localparam int CTR_GRAN_SINGULAR = 11;
  localparam int CTR_SHADOW_LOCKED = 12;
  localparam int CTR_COMMIT_APPLIED = 13;
  localparam int CTR_COMMIT_REJECTED = 14;
  localparam int CTR_BANK_EXPIRED = 15;
  localparam int CTR_RE_EQUALIZED = 16;
  localparam int CTR_RE_ABORTED = 17;
  localparam int CTR_GRAN_ABORTED = 18;
  localparam int CTR_ABORT_DONE = 19;
  localparam int CTR_RE_TRUNCATED = 20;
  localparam int CTR_COV_ACCEPTED = 21;
  localparam int CTR_COV_DROPPED = 22;
  localparam int CTR_COV_MISSING = 23;
  localparam int CTR_RE_COV_MISSING = 24;
  localparam int NCTR = 25;
  localparam int CTR_W = 32;
  localparam int CTR_INC_W = GIDX_W + 1;

  // Register map (byte addresses)
  localparam int AXIL_ADDR_W = 12;
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_STATUS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_ESTIMATE = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTR_CLEAR = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_INTAKE_LEAD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_NRB = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_BUDGET = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_DET_FLOOR = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_OUT_SHIFT = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACT_NRB = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACT_BUDGET = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACT_DET_FLOOR = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACT_OUT_SHIFT = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTR_BASE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_DESC_BASE = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACT_DESC_BASE = 12'h200;
  localparam logic [31:0] ID_VALUE = 32'h444E_4D31;

  // Release 1.0, major in [15:8] and minor in [7:0]
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;

  // Descriptor word offsets within a 16-byte descriptor
  localparam int DESC_WORD_CTRL = 0;
  localparam int DESC_WORD_COUNT = 1;
  localparam int DESC_WORD_NOISE = 2;
  localparam int DESC_WORD_MASK = 3;

  // AXI response codes
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  // Covariance group codes
  typedef enum logic [COVG_W-1:0] {
    COV_4PRB  = 2'd0,
    COV_8PRB  = 2'd1,
    COV_16PRB = 2'd2,
    COV_32PRB = 2'd3
  } dn_covg_e;

  // One allocation descriptor
  typedef struct packed {
    logic enable;
    logic [LAYER_W-1:0] layers;
    logic [1:0] gran;
    logic irc;
    logic [COVG_W-1:0] cov_group;
    logic [PRB_W-1:0] prb_start;
    logic [PRB_W-1:0] prb_count;
    logic [NOISE_W-1:0] noise_var;
    logic [MASK_W-1:0] ant_mask;
  } dn_alloc_t;

  // One slot configuration (shadow, active or previous copy)
  typedef struct packed {
    logic [PRB_W-1:0] nrb;
    logic [BUDGET_W-1:0] budget;
    logic [FLOOR_W-1:0] det_floor;
    logic [OSHIFT_W-1:0] out_shift;
    dn_alloc_t [NALLOC-1:0] alloc;
  } dn_slot_cfg_t;

  // Values derived by validation, kept beside each table copy
  typedef struct packed {
    logic [GIDX_W-1:0] gran_count;
    logic [GIDX_W-1:0] gran_base;
    logic [1:0] psize;
    logic [GIDX_W-1:0] cov_count;
    logic [GIDX_W-1:0] cov_base;
  } dn_alloc_drv_t;

  typedef struct packed {
    logic [GIDX_W:0] gran_total;
    logic [GIDX_W-1:0] cov_total;
    dn_alloc_drv_t [NALLOC-1:0] alloc;
    logic [NRB_LIMIT-1:0] block_last;
  } dn_slot_drv_t;

  // Slot context: which slot number runs under which epoch
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
  } dn_slot_ctx_t;

  // Granule header, carried from ingress to the weight bank
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [ALLOC_W-1:0] alloc;
    logic [GIDX_W-1:0] gidx;
    logic [LAYER_W-1:0] layers;
    logic [1:0] psize;
    logic block_last;
    logic [HEXP_W-1:0] hexp;
    logic [NOISE_W-1:0] noise_var;
    logic [FLOOR_W-1:0] det_floor;
    logic irc;
    logic cov_missing;
    logic cov_singular;
    logic signed [UEXP_W-1:0] uexp;
    logic [GIDX_W-1:0] cov_pos;
  } dn_gran_hdr_t;

  // Covariance entry or missing run, queued from the intake to the covariance inverter
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [GIDX_W-1:0] cov_pos;
    logic missing;
    logic [GIDX_W-1:0] run;
    logic signed [CSH_W-1:0] csh;
    logic [MASK_W-1:0] ant_mask;
    logic [NOISE_W-1:0] noise_var;
    logic [FLOOR_W-1:0] det_floor;
  } dn_cov_hdr_t;

  // Header of one covariance inverse in the ring to the whitening unit
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [GIDX_W-1:0] cov_pos;
    logic missing;
    logic singular;
    logic signed [QEXP_W-1:0] qexp;
  } dn_qring_hdr_t;

  // Sideband that dn_gram adds for the inverter and the filter
  typedef struct packed {
    logic signed [AEXP_W-1:0] aexp;
    logic [MANT_W-1:0] sigma_m;
    logic near_singular;
  } dn_gram_info_t;

  // Sample stream TUSER
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SYM_W-1:0]   sym;
    logic [SLOT_W-1:0]  slot;
  } dn_smp_user_t;

  // Estimate stream TUSER
  typedef struct packed {
    logic [5:0] reserved;
    logic cov;
    logic [GIDX_W-1:0] gran;
    logic [ALLOC_W-1:0] alloc;
    logic [EPOCH_W-1:0] epoch;
    logic [SLOT_W-1:0] slot;
  } dn_est_user_t;

  // Output stream TUSER
  typedef struct packed {
    logic [LAYER_W-1:0] layers;
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0] sym;
    logic [ALLOC_W-1:0] alloc;
    logic [FLAG_W-1:0] flags;
    logic [EPOCH_W-1:0] epoch;
    logic [NLAYER_LIMIT-1:0][SINR_W-1:0] sinr;
  } dn_out_user_t;

  // Counter increments, one field per counter
  typedef logic [NCTR-1:0][CTR_INC_W-1:0] dn_ctr_inc_t;

  // Beats of one RE and one granule
  function automatic int smp_beats(int nant);
    return (nant + BEAT_LANES - 1) / BEAT_LANES;
  endfunction

  function automatic int est_beats(int nant, int nlayer);
    return (nant * nlayer) / BEAT_LANES;
  endfunction

  // Covariance entry geometry: a header beat of exponents, then the upper triangle of M
  function automatic int cov_entries(int nant);
    return nant * (nant + 1) / 2;
  endfunction

  function automatic int cov_beats(int nant);
    return 1 + (cov_entries(nant) + BEAT_LANES - 1) / BEAT_LANES;
  endfunction

  // Covariance groups of one slot at most, every allocation with 4-PRB groups
  function automatic int cov_groups_max(int nrb_max);
    return (nrb_max + 3 * NALLOC) / 4;
  endfunction

  // PRBs of a covariance group code
  function automatic logic [5:0] cov_prbs(logic [COVG_W-1:0] code);
    return 6'd4 << code;
  endfunction

  // Largest divisor of a layer count that is at most limit
  function automatic int filt_divisor(int nlayer, int limit);
    int best;
    best = 1;
    for (int d = 1; d <= nlayer; d++) begin
      if ((nlayer % d) == 0 && d <= limit) begin
        best = d;
      end
    end
    return best;
  endfunction

  // Filter shape. A wide build takes whole antenna groups per cycle. A narrow build, with fewer
  // MACs than NLAYER squared, takes one antenna over several cycles: a block of rows of G at a
  // time, each row over one or more term cycles.
  function automatic bit filt_narrow(int nlayer, int filt_macs);
    return filt_macs < nlayer * nlayer;
  endfunction

  function automatic int filt_rows(int nlayer, int filt_macs);
    if (!filt_narrow(nlayer, filt_macs)) begin
      return nlayer;
    end
    return (filt_macs >= nlayer) ? filt_divisor(nlayer, filt_macs / nlayer) : 1;
  endfunction

  function automatic int filt_terms(int nlayer, int filt_macs);
    if (!filt_narrow(nlayer, filt_macs) || filt_macs >= nlayer) begin
      return nlayer;
    end
    return filt_divisor(nlayer, filt_macs);
  endfunction

  // Row blocks of one antenna, the cycles per antenna of passes two and three
  function automatic int filt_parts(int nlayer, int filt_macs);
    return nlayer / filt_rows(nlayer, filt_macs);
  endfunction

  // Cycles per antenna group in pass one
  function automatic int filt_split(int nlayer, int filt_macs);
    return filt_parts(nlayer, filt_macs) * (nlayer / filt_terms(nlayer, filt_macs));
  endfunction

  // Filter timing for the cycle estimate
  function automatic int filt_antennas(int nant, int nlayer, int filt_macs, int eq_ant_per_cycle);
    int group;
    group = filt_macs / (nlayer * nlayer);
    if (BEAT_LANES / nlayer < group) begin
      group = BEAT_LANES / nlayer;
    end
    if (eq_ant_per_cycle < group) begin
      group = eq_ant_per_cycle;
    end
    return (group < 1 || group > nant) ? 1 : group;
  endfunction

  // Pass one cycles of one granule
  function automatic int filt_pass_cycles(int nant, int nlayer, int filt_macs,
                                          int eq_ant_per_cycle);
    return (nant / filt_antennas(nant, nlayer, filt_macs, eq_ant_per_cycle)) *
        filt_split(nlayer, filt_macs);
  endfunction

  // Depth of a filter row buffer. The RAM wrappers build arrays of up to 4,096 bits from flops,
  // at several cells a bit, so a narrow build pads its small buffers past that size and they
  // map to register-file macros.
  function automatic int filt_buffer_depth(int depth, int width, bit narrow);
    return (narrow && depth * width <= 4096) ? 4096 / width + 1 : depth;
  endfunction

  // Cycles between layers in a narrow gain stage, two runs of its serial reciprocal
  localparam int FILT_GAIN_GAP = 22;

  // Front-end cycles of one granule, two sweeps over the used upper blocks of the inverse
  function automatic int filt_load_cycles(int layers);
    int rows;
    rows = (layers + 1) / 2;
    return (rows <= 1) ? 6 : rows * (rows + 1) + 5;
  endfunction

  // Cycles from a granule's start in the filter to its last bank write. A wide build takes
  // 3 Ng + NLAYER + 38 + Ld(L). A narrow build adds its three passes, one row block per cycle in
  // passes two and three, and a gain stage that takes FILT_GAIN_GAP cycles per layer.
  function automatic int filt_latency(int nant, int nlayer, int filt_macs, int eq_ant_per_cycle,
                                      int layers);
    int groups;
    groups = nant / filt_antennas(nant, nlayer, filt_macs, eq_ant_per_cycle);
    if (filt_narrow(nlayer, filt_macs)) begin
      return filt_pass_cycles(nant, nlayer, filt_macs, eq_ant_per_cycle) + 2 * nant *
          filt_parts(nlayer, filt_macs) + FILT_GAIN_GAP * nlayer + 34 + filt_load_cycles(layers);
    end
    return 3 * groups + nlayer + 38 + filt_load_cycles(layers);
  endfunction

  // Granules in flight. Short passes need sixteen to cover the fixed pipeline depth. A narrow
  // build keeps two, and its rate then follows the latency.
  function automatic int filt_entries(int nant, int nlayer, int filt_macs, int eq_ant_per_cycle);
    int cycles;
    cycles = filt_pass_cycles(nant, nlayer, filt_macs, eq_ant_per_cycle);
    if (filt_narrow(nlayer, filt_macs)) begin
      return 2;
    end
    return (cycles < 8) ? 16 : 8;
  endfunction

  // Cycles between granule starts in the filter: one antenna group per cycle in pass one, the
  // front end, a narrow gain stage over all NLAYER layers, or the granules in flight over the
  // latency
  function automatic int filt_cycles(int nant, int nlayer, int filt_macs, int eq_ant_per_cycle,
                                     int layers);
    int entries;
    int latency;
    int cycles;
    entries = filt_entries(nant, nlayer, filt_macs, eq_ant_per_cycle);
    latency = filt_latency(nant, nlayer, filt_macs, eq_ant_per_cycle, layers);
    cycles  = filt_pass_cycles(nant, nlayer, filt_macs, eq_ant_per_cycle) + 1;
    if (filt_load_cycles(layers) > cycles) begin
      cycles = filt_load_cycles(layers);
    end
    if (filt_narrow(nlayer, filt_macs) && FILT_GAIN_GAP * nlayer + 1 > cycles) begin
      cycles = FILT_GAIN_GAP * nlayer + 1;
    end
    if ((latency + entries) / entries > cycles) begin
      cycles = (latency + entries) / entries;
    end
    return cycles;
  endfunction

  // Cycles between granule starts set by the granules in flight alone, for a granule behind one
  // of the given layer count. A granule frees its entry only at its last bank write, so a short
  // granule behind a longer one waits for the longer latency.
  function automatic int filt_follow_cycles(int nant, int nlayer, int filt_macs,
                                            int eq_ant_per_cycle, int layers);
    int entries;
    entries = filt_entries(nant, nlayer, filt_macs, eq_ant_per_cycle);
    return (filt_latency(nant, nlayer, filt_macs, eq_ant_per_cycle, layers) + entries) / entries;
  endfunction

  // Whitening shape. Each cycle multiplies wht_terms antennas of a row of Q by as many rows of
  // Hn, over WHT_MACS / wht_terms layers, and an adder tree sums four terms a stage.
  function automatic int wht_terms(int nant, int wht_macs);
    int a;
    int b;
    int r;
    a = nant;
    b = wht_macs;
    while (b != 0) begin
      r = a % b;
      a = b;
      b = r;
    end
    return a;
  endfunction

  function automatic int wht_tree_width(int terms, int stage);
    int width;
    width = terms;
    for (int s = 0; s < stage; s++) begin
      width = (width + 3) / 4;
    end
    return width;
  endfunction

  function automatic int wht_tree_stages(int terms);
    int stages;
    int width;
    stages = 0;
    width  = terms;
    while (width > 1) begin
      width = (width + 3) / 4;
      stages++;
    end
    return stages;
  endfunction

  // Padded size for a layer count
  function automatic logic [1:0] psize_of(logic [LAYER_W-1:0] layers);
    if (layers <= 4'd2) begin
      return PSIZE_2;
    end else if (layers <= 4'd4) begin
      return PSIZE_4;
    end
    return PSIZE_8;
  endfunction

  // Bits needed to write an unsigned value, 0 for 0
  function automatic logic [6:0] bit_length(logic [63:0] value);
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        length = 7'(i + 1);
      end
    end
    return length;
  endfunction

  // Weight-path timing for the cycle estimate. Each value belongs to the unit named beside it,
  // and a change of that unit's pipeline must change it here.

  // dn_hin: the first beat of a slot opens the intake, which holds the next beat for a cycle.
  // Each unit timing constant below is timed by the unit's bound checker.
  localparam int HIN_OPEN_CYCLES = 1;

  // dn_hin: a granule that enters an empty store is offered to the Gram unit this many cycles
  // after its last beat
  localparam int HIN_READ_DELAY = 3;

  // dn_gram: cycles from the last column read of a granule to its commit into the input ring,
  // through the products, the adder tree, the scale search and the drain of the padded triangle
  function automatic int gram_latency(int gram_macs, int psize);
    return 14 + $clog2(gram_macs) + psize * (psize + 1) / 2;
  endfunction

  // dn_gram: a granule that waits for an input ring slot starts its drain in the cycle after
  // the release, and commits this many cycles plus its padded triangle after the release
  localparam int GRAM_REFILL_CYCLES = 7;

  // dn_inv: a block's first step starts this many cycles after the commit that closes it
  localparam int INV_OPEN_CYCLES = 3;

  // dn_inv: the input ring slot of a granule is released this many cycles after its last result
  localparam int INV_FREE_CYCLES = 1;

  // dn_inv: a block that waits for output ring room starts its first step this many cycles after
  // the release that makes the room
  localparam int INV_ROOM_CYCLES = 2;

  // dn_inv to dn_filt: cycles from an inverter result to the filter start of its granule, two to
  // the head of an empty output ring and one for a bank grant to an idle filter
  localparam int IRING_HANDOFF = 3;

  // dn_filt: the output ring slot of a granule is released this many cycles before the end of
  // its front end, Ld(L) minus this after its start
  localparam int FILT_FREE_LEAD = 4;

  // dn_filt and dn_wbank: the bank of a closed slot reads ready this many cycles after its last
  // write, one to the release and one to the ready state
  localparam int WBANK_READY_CYCLES = 2;

  // dn_cinv_core: terms that each lane takes per cycle, CINV_MACS / NANT rounded down to a power
  // of two that divides NANT, at most NANT / 2 and at least 1
  function automatic int cinv_terms(int nant, int cinv_macs);
    int terms;
    terms = 1;
    while (2 * terms * nant <= cinv_macs && (nant % (2 * terms)) == 0 && 2 * terms <= nant / 2) begin
      terms = 2 * terms;
    end
    return terms;
  endfunction

  // dn_cinv_core: groups in flight, each in a context of its own. Four are held where a lane
  // takes two or more terms a cycle, as at the full size, and two elsewhere to keep the small
  // builds small.
  function automatic int cinv_contexts(int nant, int cinv_macs);
    return (cinv_terms(nant, cinv_macs) >= 2) ? 4 : 2;
  endfunction

  // dn_cinv_core: issues of the sweeps of one Cholesky column or triangular inverse row, at least
  // one each
  function automatic int cinv_issues(int nant, int cinv_macs, int column);
    int terms;
    terms = cinv_terms(nant, cinv_macs);
    return (column == 0) ? 1 : (column + terms - 1) / terms;
  endfunction

  // dn_cinv_core: cycles from a taken start to q_done of a group that finds the core idle and has
  // no group after it. The header read, the first row and its store into the column buffer take
  // 6 + ceil(NANT / 16) cycles. Each Cholesky column ends 21 cycles after the issues of its sweep,
  // each triangular inverse row 12 cycles after its issues, the Q diagonal 8 cycles after its
  // issues, and the last Q column 9 cycles after the last issue of the Q columns, which issue
  // back to back.
  function automatic int cinv_latency(int nant, int cinv_macs);
    int terms;
    int cycles;
    terms  = cinv_terms(nant, cinv_macs);
    cycles = 6 + (nant + BEAT_LANES - 1) / BEAT_LANES;
    for (int j = 0; j < nant; j++) begin
      cycles += cinv_issues(nant, cinv_macs, j) + 21;
      cycles += cinv_issues(nant, cinv_macs, j) + 12;
      cycles += nant / terms - j / terms;
    end
    return cycles + nant / terms + 8 + 9;
  endfunction

  // dn_cinv_core: issue cycles of one group, which bound the interval from below
  function automatic int cinv_work(int nant, int cinv_macs);
    int terms;
    int cycles;
    terms  = cinv_terms(nant, cinv_macs);
    cycles = nant / terms;
    for (int j = 0; j < nant; j++) begin
      cycles += 2 * cinv_issues(nant, cinv_macs, j) + nant / terms - j / terms;
    end
    return cycles;
  endfunction

  // dn_cinv_core: estimate of the mean cycles between back-to-back groups. A context is held from
  // the start of its group to q_done, and its group is taken to wait, at each of its 3 NANT + 1
  // sweeps, for one sweep of another group of at most NANT / terms issues. The contexts share
  // that latency, and the issue cycles of a group set a floor. It is not a worst-case bound, and
  // it is loose where a lane takes one term a cycle.
  function automatic int cinv_interval(int nant, int cinv_macs);
    int contexts;
    int loaded;
    int shared;
    int work;
    contexts = cinv_contexts(nant, cinv_macs);
    loaded = cinv_latency(nant, cinv_macs) + (3 * nant + 1) * (nant / cinv_terms(nant, cinv_macs));
    shared = (loaded + contexts - 1) / contexts;
    work = cinv_work(nant, cinv_macs);
    return (shared > work) ? shared : work;
  endfunction

  // dn_cinv_core: cycles from a taken start to q_done of a group that shares the core with
  // others, each of its 3 NANT + 1 sweeps waiting for one sweep of another group, as
  // cinv_interval takes it
  function automatic int cinv_follow_latency(int nant, int cinv_macs);
    return cinv_latency(nant, cinv_macs) + (3 * nant + 1) * (nant / cinv_terms(nant, cinv_macs));
  endfunction

  // dn_wht: an IRC granule offered to an empty unit, with its ring entry committed two or more
  // cycles earlier, is offered to the Gram unit this many cycles later. The column reads, the
  // MAC pass of NANT rows, the adder tree and the normalization, two RAM words a cycle, follow
  // in turn.
  function automatic int wht_latency(int nant, int nlayer, int wht_macs);
    int terms;
    int stages;
    terms  = wht_terms(nant, wht_macs);
    stages = wht_tree_stages(terms);
    return (nlayer + 1) / 2 + nant * nant * nlayer / wht_macs
        + nant * nlayer / (2 * (wht_macs / terms)) + stages + 11;
  endfunction

  // dn_wht: cycles between the MAC passes of back-to-back IRC granules, when the Gram unit and
  // the H store take the output without delay. The columns of the next granule are read during
  // the pass of the one before.
  function automatic int wht_interval(int nant, int nlayer, int wht_macs);
    return nant * nant * nlayer / wht_macs + 1;
  endfunction

endpackage
