// Registers, slot tables and commit control

module dn_cfg
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int NRB_MAX = 273
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    input dn_slot_ctx_t cur_ctx,

    dn_cfg_if.cfg    cfg_bus,
    dn_commit_if.cfg commit_bus,
    dn_stat_if.cfg   stat_bus,
    dn_abort_if.cfg  abort_bus
);

  typedef enum logic [4:0] {
    KIND_NONE,
    KIND_ID,
    KIND_PARAM,
    KIND_VERSION,
    KIND_COMMIT,
    KIND_COMMIT_STATUS,
    KIND_SLOT_STATUS,
    KIND_ESTIMATE,
    KIND_IRQ_STATUS,
    KIND_IRQ_ENABLE,
    KIND_CTR_CLEAR,
    KIND_ABORT,
    KIND_INTAKE_LEAD,
    KIND_SH_GLOBAL,
    KIND_ACT_GLOBAL,
    KIND_CTR,
    KIND_SH_DESC,
    KIND_ACT_DESC
  } dn_reg_kind_e;

  localparam logic [31:0] PARAM_VALUE = {
    7'd0, PRB_W'(NRB_MAX), 4'd0, LAYER_W'(NLAYER), 2'd0, 6'(NANT)
  };

  // Register decode
  function automatic dn_reg_kind_e reg_kind(logic [AXIL_ADDR_W-1:0] addr);
    dn_reg_kind_e kind;
    kind = KIND_NONE;
    if (addr[1:0] == 2'b00) begin
      case (addr)
        REG_ID: kind = KIND_ID;
        REG_PARAM: kind = KIND_PARAM;
        REG_VERSION: kind = KIND_VERSION;
        REG_COMMIT: kind = KIND_COMMIT;
        REG_COMMIT_STATUS: kind = KIND_COMMIT_STATUS;
        REG_SLOT_STATUS: kind = KIND_SLOT_STATUS;
        REG_ESTIMATE: kind = KIND_ESTIMATE;
        REG_IRQ_STATUS: kind = KIND_IRQ_STATUS;
        REG_IRQ_ENABLE: kind = KIND_IRQ_ENABLE;
        REG_CTR_CLEAR: kind = KIND_CTR_CLEAR;
        REG_ABORT: kind = KIND_ABORT;
        REG_INTAKE_LEAD: kind = KIND_INTAKE_LEAD;
        default: begin
          if (addr[AXIL_ADDR_W-1:4] == REG_SH_NRB[AXIL_ADDR_W-1:4]) begin
            kind = KIND_SH_GLOBAL;
          end else if (addr[AXIL_ADDR_W-1:4] == REG_ACT_NRB[AXIL_ADDR_W-1:4]) begin
            kind = KIND_ACT_GLOBAL;
          end else if (addr >= REG_CTR_BASE && addr < REG_CTR_BASE + AXIL_ADDR_W'(4 * NCTR)) begin
            kind = KIND_CTR;
          end else if (addr[AXIL_ADDR_W-1:8] == REG_SH_DESC_BASE[AXIL_ADDR_W-1:8]) begin
            kind = KIND_SH_DESC;
          end else if (addr[AXIL_ADDR_W-1:8] == REG_ACT_DESC_BASE[AXIL_ADDR_W-1:8]) begin
            kind = KIND_ACT_DESC;
          end
        end
      endcase
    end
    return kind;
  endfunction

  function automatic dn_slot_cfg_t reset_table();
    dn_slot_cfg_t table_value;
    table_value = '0;
    table_value.nrb = PRB_W'(NRB_MAX);
    table_value.budget = BUDGET_RESET;
    table_value.det_floor = FLOOR_RESET;
    table_value.out_shift = OSHIFT_RESET;
    return table_value;
  endfunction

  // Register words of a table copy
  function automatic logic [31:0] global_word(logic [PRB_W-1:0] nrb, logic [BUDGET_W-1:0] budget,
                                              logic [FLOOR_W-1:0] det_floor,
                                              logic [OSHIFT_W-1:0] out_shift, logic [1:0] word);
    logic [31:0] value;
    case (word)
      2'd0: value = 32'(nrb);
      2'd1: value = 32'(budget);
      2'd2: value = 32'(det_floor);
      default: value = 32'(out_shift);
    endcase
    return value;
  endfunction

  function automatic logic [31:0] desc_word(dn_alloc_t alloc, logic [1:0] word);
    logic [31:0] value;
    value = '0;
    case (word)
      2'(DESC_WORD_CTRL): begin
        value[0] = alloc.enable;
        value[7:4] = alloc.layers;
        value[9:8] = alloc.gran;
        value[10] = alloc.irc;
        value[13:12] = alloc.cov_group;
        value[24:16] = alloc.prb_start;
      end
      2'(DESC_WORD_COUNT): value[PRB_W-1:0] = alloc.prb_count;
      2'(DESC_WORD_NOISE): value = alloc.noise_var;
      default: value = alloc.ant_mask;
    endcase
    return value;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  function automatic dn_alloc_t desc_update(dn_alloc_t alloc, logic [1:0] word, logic [31:0] value);
    dn_alloc_t next_alloc;
    next_alloc = alloc;
    case (word)
      2'(DESC_WORD_CTRL): begin
        next_alloc.enable = value[0];
        next_alloc.layers = value[7:4];
        next_alloc.gran = value[9:8];
        next_alloc.irc = value[10];
        next_alloc.cov_group = value[13:12];
        next_alloc.prb_start = value[24:16];
      end
      2'(DESC_WORD_COUNT): next_alloc.prb_count = value[PRB_W-1:0];
      2'(DESC_WORD_NOISE): next_alloc.noise_var = value;
      default: next_alloc.ant_mask = value;
    endcase
    return next_alloc;
  endfunction

  // Register port
  logic wr_en;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_error;
  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic [31:0] rd_data;
  logic rd_error;

  dn_cfg_axil u_axil (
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
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_error(wr_error),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .rd_error(rd_error)
  );

  // Register state
  dn_commit_state_e state_q;
  dn_slot_cfg_t shadow_q;
  dn_slot_cfg_t active_q;
  dn_slot_cfg_t previous_q;
  dn_slot_drv_t active_drv_q;
  dn_slot_drv_t previous_drv_q;
  logic [LEAD_W-1:0] intake_lead_q;
  logic [IRQ_W-1:0] irq_enable_q;
  dn_val_code_e last_code_q;
  logic [ALLOC_W-1:0] last_index_q;
  logic result_valid_q;
  logic [ESTIMATE_W-1:0] estimate_q;
  logic ev_shadow_locked_q;
  logic ev_commit_applied_q;
  logic ev_commit_rejected_q;

  // Write decode
  dn_reg_kind_e wr_kind;
  logic [1:0] wr_word;
  logic [ALLOC_W-1:0] wr_alloc;
  logic locked;
  logic wr_shadow;
  logic shadow_refused;
  logic shadow_global_write;
  logic shadow_desc_write;
  logic commit_start;
  logic abort_busy_q;
  logic abort_start;
  logic [31:0] shadow_old_word;
  logic [31:0] shadow_new_word;

  assign wr_kind = reg_kind(wr_addr);
  assign wr_word = wr_addr[3:2];
  assign wr_alloc = wr_addr[7:4];
  assign locked = (state_q != COMMIT_IDLE);
  assign wr_shadow = (wr_kind == KIND_SH_GLOBAL) || (wr_kind == KIND_SH_DESC);
  assign shadow_refused = wr_en && wr_shadow && locked;
  assign shadow_global_write = wr_en && !locked && (wr_kind == KIND_SH_GLOBAL);
  assign shadow_desc_write = wr_en && !locked && (wr_kind == KIND_SH_DESC);
  assign commit_start = wr_en && !locked && (wr_kind == KIND_COMMIT) && wr_strb[0] && wr_data[0];
  assign abort_start = wr_en && !abort_busy_q && (wr_kind == KIND_ABORT) && wr_strb[0] && wr_data[0];

  always_comb begin
    case (wr_kind)
      KIND_IRQ_STATUS, KIND_IRQ_ENABLE, KIND_CTR_CLEAR, KIND_INTAKE_LEAD: wr_error = 1'b0;
      KIND_COMMIT, KIND_SH_GLOBAL, KIND_SH_DESC: wr_error = locked;
      KIND_ABORT: wr_error = abort_busy_q;
      default: wr_error = 1'b1;
    endcase
  end

  assign shadow_old_word = (wr_kind == KIND_SH_DESC) ? desc_word(
      shadow_q.alloc[wr_alloc], wr_word
  ) : global_word(
      shadow_q.nrb, shadow_q.budget, shadow_q.det_floor, shadow_q.out_shift, wr_word
  );
  assign shadow_new_word = merge_bytes(shadow_old_word, wr_data, wr_strb);

  // Shadow copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= reset_table();
    end else if (shadow_global_write) begin
      case (wr_word)
        2'd0: shadow_q.nrb <= shadow_new_word[PRB_W-1:0];
        2'd1: shadow_q.budget <= shadow_new_word[BUDGET_W-1:0];
        2'd2: shadow_q.det_floor <= shadow_new_word[FLOOR_W-1:0];
        default: shadow_q.out_shift <= shadow_new_word[OSHIFT_W-1:0];
      endcase
    end else if (shadow_desc_write) begin
      shadow_q.alloc[wr_alloc] <= desc_update(shadow_q.alloc[wr_alloc], wr_word, shadow_new_word);
    end
  end

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_lead_q <= LEAD_RESET;
      irq_enable_q  <= '0;
    end else if (wr_en) begin
      if (wr_kind == KIND_INTAKE_LEAD) begin
        intake_lead_q <= LEAD_W'(merge_bytes(32'(intake_lead_q), wr_data, wr_strb));
      end
      if (wr_kind == KIND_IRQ_ENABLE) begin
        irq_enable_q <= IRQ_W'(merge_bytes(32'(irq_enable_q), wr_data, wr_strb));
      end
    end
  end

  // Commit state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= COMMIT_IDLE;
      last_code_q <= VAL_OK;
      last_index_q <= '0;
      result_valid_q <= 1'b0;
      estimate_q <= '0;
    end else begin
      case (state_q)
        COMMIT_IDLE: begin
          if (commit_start) begin
            state_q <= COMMIT_VALIDATING;
          end
        end
        COMMIT_VALIDATING: begin
          if (commit_bus.done) begin
            state_q <= commit_bus.ok ? COMMIT_PENDING : COMMIT_IDLE;
            last_code_q <= dn_val_code_e'(commit_bus.code);
            result_valid_q <= 1'b1;
            if (!commit_bus.ok) begin
              last_index_q <= commit_bus.alloc_idx;
            end
            if (commit_bus.ok || (commit_bus.code == VAL_OVER_BUDGET)) begin
              estimate_q <= commit_bus.estimate;
            end
          end
        end
        COMMIT_PENDING: begin
          if (commit_bus.apply) begin
            state_q <= COMMIT_IDLE;
          end
        end
        default: state_q <= COMMIT_IDLE;
      endcase
    end
  end

  // Active and previous copies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= reset_table();
      previous_q <= reset_table();
      active_drv_q <= '0;
      previous_drv_q <= '0;
    end else if (commit_bus.boundary) begin
      previous_q <= active_q;
      previous_drv_q <= active_drv_q;
      if (commit_bus.apply) begin
        active_q <= shadow_q;
        active_drv_q <= commit_bus.derived;
      end
    end
  end

  // Abort in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_busy_q <= 1'b0;
    end else if (abort_start) begin
      abort_busy_q <= 1'b1;
    end else if (abort_bus.done) begin
      abort_busy_q <= 1'b0;
    end
  end

  assign abort_bus.req = abort_start;

  // Events for the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_shadow_locked_q   <= 1'b0;
      ev_commit_applied_q  <= 1'b0;
      ev_commit_rejected_q <= 1'b0;
    end else begin
      ev_shadow_locked_q   <= shadow_refused;
      ev_commit_applied_q  <= commit_bus.apply;
      ev_commit_rejected_q <= (state_q == COMMIT_VALIDATING) && commit_bus.done && !commit_bus.ok;
    end
  end

  // Read mux
  dn_reg_kind_e rd_kind;
  logic [1:0] rd_word;
  logic [ALLOC_W-1:0] rd_alloc;

  assign rd_kind  = reg_kind(rd_addr);
  assign rd_word  = rd_addr[3:2];
  assign rd_alloc = rd_addr[7:4];

  always_comb begin
    rd_data  = '0;
    rd_error = 1'b0;
    case (rd_kind)
      KIND_ID: rd_data = ID_VALUE;
      KIND_PARAM: rd_data = PARAM_VALUE;
      KIND_VERSION: rd_data = VERSION_VALUE;
      KIND_COMMIT_STATUS: begin
        rd_data[1:0]  = state_q;
        rd_data[7:4]  = last_code_q;
        rd_data[11:8] = last_index_q;
        rd_data[16]   = result_valid_q;
      end
      KIND_SLOT_STATUS: begin
        rd_data[EPOCH_W-1:0] = cur_ctx.epoch;
        rd_data[8+:SLOT_W] = cur_ctx.slot;
        rd_data[16] = cur_ctx.valid;
      end
      KIND_ESTIMATE: rd_data[ESTIMATE_W-1:0] = estimate_q;
      KIND_IRQ_STATUS: rd_data[IRQ_W-1:0] = stat_bus.irq_status;
      KIND_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable_q;
      KIND_INTAKE_LEAD: rd_data[LEAD_W-1:0] = intake_lead_q;
      KIND_ABORT: rd_data[0] = abort_busy_q;
      KIND_SH_GLOBAL:
      rd_data = global_word(shadow_q.nrb, shadow_q.budget, shadow_q.det_floor, shadow_q.out_shift,
                            rd_word);
      KIND_ACT_GLOBAL:
      rd_data = global_word(active_q.nrb, active_q.budget, active_q.det_floor, active_q.out_shift,
                            rd_word);
      KIND_CTR: rd_data = stat_bus.ctr[rd_addr[6:2]];
      KIND_SH_DESC: rd_data = desc_word(shadow_q.alloc[rd_alloc], rd_word);
      KIND_ACT_DESC: rd_data = desc_word(active_q.alloc[rd_alloc], rd_word);
      KIND_COMMIT, KIND_CTR_CLEAR: rd_data = '0;
      default: rd_error = 1'b1;
    endcase
  end

  // Commit request and tables
  assign commit_bus.start = commit_start;
  assign commit_bus.shadow = shadow_q;
  assign commit_bus.pending = (state_q == COMMIT_PENDING);

  assign cfg_bus.active = active_q;
  assign cfg_bus.previous = previous_q;
  assign cfg_bus.active_drv = active_drv_q;
  assign cfg_bus.previous_drv = previous_drv_q;
  assign cfg_bus.intake_lead = intake_lead_q;

  // Counter and interrupt control
  assign stat_bus.ev_shadow_locked = ev_shadow_locked_q;
  assign stat_bus.ev_commit_applied = ev_commit_applied_q;
  assign stat_bus.ev_commit_rejected = ev_commit_rejected_q;
  assign stat_bus.ctr_clear = wr_en && (wr_kind == KIND_CTR_CLEAR) && wr_strb[0] && wr_data[0];
  assign stat_bus.irq_enable = irq_enable_q;
  assign stat_bus.irq_clear = (wr_en && (wr_kind == KIND_IRQ_STATUS)) ? IRQ_W'(merge_bytes(
      '0, wr_data, wr_strb
  )) : '0;

endmodule
