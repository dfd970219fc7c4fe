// Test plan cover points

// The model below uses blocking assignments on purpose, so that each covergroup samples the
// values set earlier in the same clock edge.
// The simulator reports the members it adds to every covergroup as unused.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
module tb_coverage
  import dn_pkg::*;
(
    input logic clk,
    tb_ctl_if ctl,
    tb_axil_if axil,
    tb_axis_if est,
    tb_axis_if smp,
    tb_axis_if eq
);

  // Register port transactions
  logic [11:0] write_addr, read_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic aw_done, w_done;
  logic write_accepted;

  always_comb begin
    write_accepted = (aw_done || (axil.awvalid && axil.awready))
        && (w_done || (axil.wvalid && axil.wready))
        && ((axil.awvalid && axil.awready) || (axil.wvalid && axil.wready));
  end

  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      aw_done <= 1'b0;
      w_done  <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) write_addr <= axil.awaddr;
      if (axil.wvalid && axil.wready) begin
        write_data <= axil.wdata;
        write_strb <= axil.wstrb;
      end
      if (write_accepted) begin
        aw_done <= 1'b0;
        w_done  <= 1'b0;
      end else begin
        if (axil.awvalid && axil.awready) aw_done <= 1'b1;
        if (axil.wvalid && axil.wready) w_done <= 1'b1;
      end
      if (axil.arvalid && axil.arready) read_addr <= axil.araddr;
    end
  end

  wire [11:0] accepted_addr = (axil.awvalid && axil.awready) ? axil.awaddr : write_addr;
  wire [31:0] accepted_data = (axil.wvalid && axil.wready) ? axil.wdata : write_data;
  wire [3:0] accepted_strb = (axil.wvalid && axil.wready) ? axil.wstrb : write_strb;
  wire commit_write = write_accepted && accepted_addr == REG_COMMIT
      && accepted_data[0] && accepted_strb[0];
  wire abort_write = write_accepted && accepted_addr == REG_ABORT
      && accepted_data[0] && accepted_strb[0];
  wire boundary = ctl.sym_strobe && ctl.sym_index == 4'd0;
  wire write_response = axil.bvalid && axil.bready && axil.bresp == 2'b00;

  // Shadow, committed and applied tables
  logic [31:0] shadow_word0[16];
  logic [31:0] shadow_mask[16];
  logic [31:0] committed_word0[16];
  logic [31:0] committed_mask[16];
  logic [31:0] applied_mask[16];
  logic applied_enable[16];
  logic [3:0] layers_of[16][16];
  logic [3:0] previous_epoch;
  logic previous_rst_n;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  // Cover point values, set just before each sample
  int alloc_layers, alloc_gran;
  int program_prev, program_now;
  int commit_offset;
  int reject_code;
  logic [6:0] out_flags;
  logic out_late, out_stalled;
  int abort_phase;
  logic mask_changed;

  covergroup cg_alloc;
    layers: coverpoint alloc_layers {
      bins l1 = {1}; bins l2 = {2}; bins l3 = {3}; bins l4 = {4};
      bins l5 = {5}; bins l6 = {6}; bins l7 = {7}; bins l8 = {8};
    }
    gran: coverpoint alloc_gran {bins prb1 = {0}; bins prb2 = {1}; bins prb4 = {2};}
    layers_x_gran: cross layers, gran;
  endgroup

  covergroup cg_program;
    previous: coverpoint program_prev {bins p2 = {2}; bins p4 = {4}; bins p8 = {8};}
    current: coverpoint program_now {bins p2 = {2}; bins p4 = {4}; bins p8 = {8};}
    switch: cross previous, current;
  endgroup

  covergroup cg_commit;
    offset: coverpoint commit_offset {bins cycle_before = {-1}; bins boundary_cycle = {0}; bins cycle_after = {1};}
  endgroup

  covergroup cg_reject;
    code: coverpoint reject_code {
      bins illegal_field = {1}; bins prb_range = {2}; bins layers_ant = {3};
      bins overlap = {4}; bins over_budget = {5};
    }
  endgroup

  covergroup cg_flags;
    near_singular: coverpoint out_flags[0] {bins set = {1};}
    est_missing: coverpoint out_flags[1] {bins set = {1};}
    epoch_mismatch: coverpoint out_flags[2] {bins set = {1};}
    late: coverpoint out_flags[3] {bins set = {1};}
    unknown_slot: coverpoint out_flags[4] {bins set = {1};}
    aborted: coverpoint out_flags[5] {bins set = {1};}
    truncated: coverpoint out_flags[6] {bins set = {1};}
  endgroup

  covergroup cg_late;
    late: coverpoint out_late {bins set = {1};}
    stalled: coverpoint out_stalled {bins stalled = {1};}
    late_x_stalled: cross late, stalled;
  endgroup

  covergroup cg_abort;
    phase: coverpoint abort_phase {bins quiet = {0}; bins filling = {1}; bins draining = {2}; bins stalled = {3};}
  endgroup

  covergroup cg_mask;
    change: coverpoint mask_changed {bins changed = {1};}
  endgroup

  cg_alloc cov_alloc = new;
  cg_program cov_program = new;
  cg_commit cov_commit = new;
  cg_reject cov_reject = new;
  cg_flags cov_flags = new;
  cg_late cov_late = new;
  cg_abort cov_abort = new;
  cg_mask cov_mask = new;

  function automatic int program_of(logic [3:0] layers);
    return layers <= 2 ? 2 : layers <= 4 ? 4 : 8;
  endfunction

  // Port activity history
  longint last_commit_cycle, last_boundary_cycle, boundary_before, last_sample_cycle;
  logic est_first;
  int last_program;

  initial begin
    last_commit_cycle = -10;
    last_boundary_cycle = -10;
    boundary_before = -20;
    last_sample_cycle = -1000;
    last_program = 0;
  end

  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      for (int a = 0; a < 16; a++) begin
        shadow_word0[a] = '0;
        shadow_mask[a] = '0;
        committed_word0[a] = '0;
        committed_mask[a] = '0;
        applied_mask[a] = '0;
        applied_enable[a] = 1'b0;
        for (int e = 0; e < 16; e++) layers_of[e][a] = '0;
      end
      est_first = 1'b1;
      last_program = 0;
    end else begin

      // Track shadow writes the block accepted
      if (write_response && write_addr >= REG_SH_DESC_BASE
          && write_addr < REG_SH_DESC_BASE + 12'd256) begin
        automatic int a = int'(write_addr[7:4]);
        automatic int w = int'(write_addr[3:2]);
        if (w == 0) shadow_word0[a] = merge(shadow_word0[a], write_data, write_strb);
        if (w == 3) shadow_mask[a] = merge(shadow_mask[a], write_data, write_strb);
      end

      // Lock a copy of the shadow table at the commit write
      if (commit_write) begin
        committed_word0 = shadow_word0;
        committed_mask = shadow_mask;
      end

      // Sample an accepted commit against the nearest boundary strobe
      if (commit_write) last_commit_cycle = ctl.cycle;
      if (boundary) begin
        boundary_before = last_boundary_cycle;
        last_boundary_cycle = ctl.cycle;
      end
      if (write_response && write_addr == REG_COMMIT) begin
        for (int k = 0; k < 2; k++) begin
          commit_offset = int'(last_commit_cycle - (k == 0 ? last_boundary_cycle : boundary_before));
          if (commit_offset >= -1 && commit_offset <= 1) cov_commit.sample();
        end
      end

      // Sample an applied table at its epoch change
      if (previous_rst_n && ctl.active_epoch != previous_epoch) begin
        mask_changed = 1'b0;
        for (int a = 0; a < 16; a++) begin
          layers_of[ctl.active_epoch][a] = committed_word0[a][0] ? committed_word0[a][7:4] : 4'd0;
          if (committed_word0[a][0]) begin
            alloc_layers = int'(committed_word0[a][7:4]);
            alloc_gran = int'(committed_word0[a][9:8]);
            cov_alloc.sample();
            if (applied_enable[a] && applied_mask[a] != committed_mask[a]) mask_changed = 1'b1;
          end
          applied_enable[a] = committed_word0[a][0];
          applied_mask[a] = committed_mask[a];
        end
        cov_mask.sample();
      end

      // Sample the program of each granule against the one before
      if (est.tvalid && est.tready) begin
        if (est_first) begin
          automatic logic [3:0] layers = layers_of[est.tuser[11:8]][est.tuser[15:12]];
          if (layers != 0) begin
            program_now = program_of(layers);
            if (last_program != 0) begin
              program_prev = last_program;
              cov_program.sample();
            end
            last_program = program_now;
          end
        end
        est_first = est.tlast;
      end

      // Sample reject codes read from COMMIT_STATUS
      if (axil.rvalid && axil.rready && read_addr == REG_COMMIT_STATUS && axil.rresp == 2'b00
          && axil.rdata[16] && axil.rdata[1:0] == 2'd0) begin
        reject_code = int'(axil.rdata[7:4]);
        cov_reject.sample();
      end

      // Sample output flags and late releases under backpressure
      if (eq.tvalid) begin
        out_flags = eq.tuser[138:132];
        out_late = eq.tuser[135];
        out_stalled = !eq.tready;
        cov_late.sample();
        if (eq.tready) cov_flags.sample();
      end

      // Sample the port state at an abort write
      if (smp.tvalid && smp.tready) last_sample_cycle = ctl.cycle;
      if (abort_write) begin
        abort_phase = eq.tvalid ? (eq.tready ? 2 : 3) : (ctl.cycle - last_sample_cycle <= 64 ? 1 : 0);
      end
      if (write_response && write_addr == REG_ABORT) cov_abort.sample();
    end
    previous_epoch = ctl.active_epoch;
    previous_rst_n = ctl.rst_n;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on BLKSEQ
