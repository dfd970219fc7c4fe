// Weight bank unit test

module tb_wbank;
  import dn_pkg::*;

  localparam int NANT = 8;
  localparam int NLAYER = 2;
  localparam int NRB_MAX = 6;
  localparam int EQ_ANT_PER_CYCLE = 4;
  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int WGT_WORD_W = NLAYER * EQ_ANT_PER_CYCLE * 2 * WGT_W;
  localparam int META_W = NLAYER * (WEXP_W + SINR_W) + FLAG_W;
  localparam int GI_W = $clog2(NRB_MAX);
  localparam int WATCHDOG = 200000;
  localparam int RANDOM_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n;
  int   passed = 0;
  int   failed = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();
  dn_abort_if abort_bus ();

  logic abort_start = 1'b0;
  assign abort_bus.start = abort_start;

  dn_wbank_wr_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) wr_bus ();

  dn_bank_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) bank_bus ();

  dn_wbank #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus(cfg_bus.user),
      .wbank_wr_bus(wr_bus.bank),
      .bank_bus(bank_bus.bank),
      .stat_bus(stat_bus.wbank),
      .abort_bus(abort_bus.wbank)
  );

  // Reference state of both banks
  dn_bank_state_e ref_state[2];
  logic [SLOT_W-1:0] ref_slot[2];
  logic [EPOCH_W-1:0] ref_epoch[2];
  logic ref_expired[2];
  logic [WGT_WORD_W-1:0] ref_wgt[2][NRB_MAX][WORDS];
  logic [META_W-1:0] ref_meta[2][NRB_MAX];
  logic ref_present[2][NRB_MAX];
  logic ref_written[2][NRB_MAX][WORDS];
  int expired_events = 0;
  int lost_events = 0;
  int prod_grants = 0;
  int cons_grants = 0;
  int aborts = 0;

  // Pending read results, RD_LAT cycles deep
  typedef struct {
    logic valid;
    logic [WGT_WORD_W-1:0] wgt;
    logic written;
    logic [META_W-1:0] meta;
    logic present;
  } read_exp_t;
  read_exp_t read_pipe[2];

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Clear every input
  task automatic idle_inputs();
    wr_bus.acq_req = 1'b0;
    wr_bus.acq_slot = '0;
    wr_bus.acq_epoch = '0;
    wr_bus.rel = 1'b0;
    wr_bus.wr_en = 1'b0;
    wr_bus.wr_gidx = '0;
    wr_bus.wr_word = '0;
    wr_bus.wr_wgt = '0;
    wr_bus.meta_en = 1'b0;
    wr_bus.meta_gidx = '0;
    wr_bus.meta_wexp = '0;
    wr_bus.meta_sinr = '0;
    wr_bus.meta_flags = '0;
    bank_bus.acq_req = 1'b0;
    bank_bus.acq_bank = 1'b0;
    bank_bus.rel = 1'b0;
    bank_bus.rel_bank = 1'b0;
    bank_bus.rd_en = 1'b0;
    bank_bus.rd_bank = 1'b0;
    bank_bus.rd_gidx = '0;
    bank_bus.rd_word = '0;
    cfg_bus.boundary = 1'b0;
    abort_start = 1'b0;
  endtask

  function automatic logic [SLOT_W-1:0] age_of(input logic [SLOT_W-1:0] tag);
    return cfg_bus.cur.slot - tag;
  endfunction

  // Compare outputs with the reference, then advance both by one clock
  task automatic step();
    logic exp_pgnt;
    logic exp_pbank;
    logic exp_lost;
    logic exp_cgnt;
    logic exp_ev;
    logic free_found;
    logic write_found;
    logic free_b;
    logic write_b;
    logic expire[2];
    dn_bank_state_e next_state[2];
    logic next_expired[2];

    #1;
    free_found = 1'b0;
    write_found = 1'b0;
    free_b = 1'b0;
    write_b = 1'b0;
    for (int b = 1; b >= 0; b--) begin
      if (ref_state[b] == BANK_FREE) begin
        free_found = 1'b1;
        free_b = 1'(b);
      end
      if (ref_state[b] == BANK_WRITE) begin
        write_found = 1'b1;
        write_b = 1'(b);
      end
    end
    for (int b = 0; b < 2; b++) begin
      expire[b] = cfg_bus.boundary && (age_of(ref_slot[b]) >= 2);
    end
    exp_pgnt = wr_bus.acq_req && (age_of(wr_bus.acq_slot) < 2) && free_found && !write_found &&
        !abort_start;
    exp_pbank = free_b;
    exp_lost = (write_found && expire[write_b]) ||
        (wr_bus.acq_req && !write_found && (age_of(wr_bus.acq_slot) >= 2));
    exp_cgnt = bank_bus.acq_req && (ref_state[bank_bus.acq_bank] == BANK_READY) &&
        !expire[bank_bus.acq_bank] && !abort_start;
    exp_ev = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (expire[b] && (ref_state[b] == BANK_WRITE || ref_state[b] == BANK_READY)) begin
        exp_ev = 1'b1;
      end
    end

    check("producer grant", wr_bus.acq_gnt === exp_pgnt);
    if (exp_pgnt) begin
      check("producer bank", wr_bus.acq_bank === exp_pbank);
    end
    check("lost", wr_bus.lost === exp_lost);
    check("consumer grant", bank_bus.acq_gnt === exp_cgnt);
    check("expiry event", stat_bus.ev_bank_expired === exp_ev);
    if (exp_ev) expired_events++;
    if (exp_lost) lost_events++;
    if (abort_start) aborts++;
    if (exp_pgnt) prod_grants++;
    if (exp_cgnt) cons_grants++;

    // Reference next state
    for (int b = 0; b < 2; b++) begin
      next_state[b]   = ref_state[b];
      next_expired[b] = ref_expired[b];
      case (ref_state[b])
        BANK_FREE:
        if (exp_pgnt && free_b == 1'(b)) begin
          next_state[b]   = BANK_WRITE;
          next_expired[b] = 1'b0;
        end
        BANK_WRITE:
        if (expire[b] || abort_start) next_state[b] = BANK_FREE;
        else if (wr_bus.rel) next_state[b] = BANK_READY;
        BANK_READY:
        if (expire[b] || abort_start) next_state[b] = BANK_FREE;
        else if (exp_cgnt && bank_bus.acq_bank == 1'(b)) next_state[b] = BANK_READ;
        BANK_READ:
        if (bank_bus.rel && bank_bus.rel_bank == 1'(b)) begin
          next_state[b]   = BANK_FREE;
          next_expired[b] = 1'b0;
        end else if (expire[b] || abort_start) begin
          next_expired[b] = 1'b1;
        end
        default: next_state[b] = BANK_FREE;
      endcase
    end

    // Reference storage
    if (write_found && wr_bus.wr_en) begin
      ref_wgt[write_b][GI_W'(wr_bus.wr_gidx)][wr_bus.wr_word] = wr_bus.wr_wgt;
      ref_written[write_b][GI_W'(wr_bus.wr_gidx)][wr_bus.wr_word] = 1'b1;
    end
    if (write_found && wr_bus.meta_en) begin
      ref_meta[write_b][GI_W'(wr_bus.meta_gidx)] = {
        wr_bus.meta_flags, wr_bus.meta_sinr, wr_bus.meta_wexp
      };
      ref_present[write_b][GI_W'(wr_bus.meta_gidx)] = 1'b1;
    end
    read_pipe[1] = read_pipe[0];
    read_pipe[0].valid = bank_bus.rd_en;
    if (bank_bus.rd_en) begin
      read_pipe[0].wgt = ref_wgt[bank_bus.rd_bank][GI_W'(bank_bus.rd_gidx)][bank_bus.rd_word];
      read_pipe[0].written = ref_written[bank_bus.rd_bank][GI_W'(bank_bus.rd_gidx)][bank_bus.rd_word];
      read_pipe[0].meta = ref_meta[bank_bus.rd_bank][GI_W'(bank_bus.rd_gidx)];
      read_pipe[0].present = ref_present[bank_bus.rd_bank][GI_W'(bank_bus.rd_gidx)];
    end
    if (exp_pgnt) begin
      ref_slot[free_b]  = wr_bus.acq_slot;
      ref_epoch[free_b] = wr_bus.acq_epoch;
      for (int g = 0; g < NRB_MAX; g++) ref_present[free_b][g] = 1'b0;
    end
    for (int b = 0; b < 2; b++) begin
      ref_state[b]   = next_state[b];
      ref_expired[b] = next_expired[b];
    end

    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end

    // Status and read data after the edge
    #1;
    for (int b = 0; b < 2; b++) begin
      check("bank state", bank_bus.state[b] == 2'(ref_state[b]));
      check("bank expired", bank_bus.expired[b] === ref_expired[b]);
      if (ref_state[b] != BANK_FREE) begin
        check("bank slot", bank_bus.slot[b] === ref_slot[b]);
        check("bank epoch", bank_bus.epoch[b] === ref_epoch[b]);
      end
    end
    if (read_pipe[1].valid) begin
      if (read_pipe[1].written) begin
        check("read weights", bank_bus.rd_wgt === read_pipe[1].wgt);
      end
      check("read present", bank_bus.rd_present === read_pipe[1].present);
      if (read_pipe[1].present) begin
        check("read meta",
              {bank_bus.rd_flags, bank_bus.rd_sinr, bank_bus.rd_wexp} === read_pipe[1].meta);
      end
    end
    idle_inputs();
  endtask

  task automatic boundary_to(input logic [SLOT_W-1:0] slot_num);
    cfg_bus.cur.slot  = slot_num;
    cfg_bus.cur.valid = 1'b1;
    cfg_bus.boundary  = 1'b1;
  endtask

  function automatic logic [WGT_WORD_W-1:0] random_word();
    logic [WGT_WORD_W-1:0] value;
    for (int i = 0; i < WGT_WORD_W; i += 32) begin
      value[i+:32] = $urandom;
    end
    return value;
  endfunction

  // Drive one producer write of a weight word or a meta word
  task automatic write_granule_part(input logic [GIDX_W-1:0] gidx, input logic word,
                                    input logic meta);
    if (meta) begin
      wr_bus.meta_en = 1'b1;
      wr_bus.meta_gidx = gidx;
      wr_bus.meta_wexp = {NLAYER{8'($urandom)}};
      wr_bus.meta_sinr = {NLAYER{16'($urandom)}};
      wr_bus.meta_flags = 8'($urandom);
    end else begin
      wr_bus.wr_en   = 1'b1;
      wr_bus.wr_gidx = gidx;
      wr_bus.wr_word = word;
      wr_bus.wr_wgt  = random_word();
    end
  endtask

  task automatic producer_acquire(input logic [SLOT_W-1:0] slot_num);
    wr_bus.acq_req   = 1'b1;
    wr_bus.acq_slot  = slot_num;
    wr_bus.acq_epoch = 4'(slot_num);
  endtask

  task automatic consumer_acquire(input logic bank);
    bank_bus.acq_req  = 1'b1;
    bank_bus.acq_bank = bank;
  endtask

  task automatic consumer_release(input logic bank);
    bank_bus.rel = 1'b1;
    bank_bus.rel_bank = bank;
  endtask

  // Fill granules of the producer bank, leaving gaps where present is false
  task automatic fill_bank(input int skip_gidx);
    for (int g = 0; g < NRB_MAX; g++) begin
      if (g != skip_gidx) begin
        for (int w = 0; w < WORDS; w++) begin
          write_granule_part(GIDX_W'(g), 1'(w), 1'b0);
          step();
        end
        write_granule_part(GIDX_W'(g), 1'b0, 1'b1);
        step();
      end
    end
  endtask

  task automatic read_bank(input logic bank);
    for (int g = 0; g < NRB_MAX; g++) begin
      for (int w = 0; w < WORDS; w++) begin
        bank_bus.rd_en   = 1'b1;
        bank_bus.rd_bank = bank;
        bank_bus.rd_gidx = GIDX_W'(g);
        bank_bus.rd_word = 1'(w);
        step();
      end
    end
    step();
    step();
  endtask

  // Directed: acquire, fill, release, consume
  task automatic test_handshake();
    $display("[handshake] producer fills bank 0 of slot 10, consumer reads it");
    boundary_to(8'd10);
    step();
    producer_acquire(8'd10);
    step();
    check("bank 0 in WRITE", ref_state[0] == BANK_WRITE);
    fill_bank(3);
    wr_bus.rel = 1'b1;
    step();
    consumer_acquire(1'b0);
    step();
    check("bank 0 in READ", ref_state[0] == BANK_READ);
    read_bank(1'b0);
    consumer_release(1'b0);
    step();
    check("bank 0 FREE again", ref_state[0] == BANK_FREE);
  endtask

  // Release each bank held in READ, one a cycle
  task automatic release_read_banks();
    for (int b = 0; b < 2; b++) begin
      if (ref_state[b] == BANK_READ) begin
        consumer_release(1'(b));
        step();
      end
    end
  endtask

  // Directed: an abort with one bank READ and one WRITE, requests held high
  task automatic test_abort();
    logic [SLOT_W-1:0] slot_num;
    $display("[abort] abort with bank 0 READ and bank 1 WRITE");
    slot_num = cfg_bus.cur.slot;
    release_read_banks();
    abort_start = 1'b1;
    step();
    check("both banks free before the abort test",
          ref_state[0] == BANK_FREE && ref_state[1] == BANK_FREE);
    producer_acquire(slot_num);
    step();
    fill_bank(-1);
    wr_bus.rel = 1'b1;
    step();
    consumer_acquire(1'b0);
    step();
    producer_acquire(slot_num);
    step();
    check("bank 0 READ and bank 1 WRITE", ref_state[0] == BANK_READ && ref_state[1] == BANK_WRITE);
    abort_start = 1'b1;
    write_granule_part(GIDX_W'(0), 1'b0, 1'b1);
    consumer_acquire(1'b1);
    step();
    check("abort frees the producer bank and expires the read one",
          bank_bus.state[1] == BANK_FREE && bank_bus.state[0] == BANK_READ && bank_bus.expired[0]);
    bank_bus.rd_en   = 1'b1;
    bank_bus.rd_bank = 1'b0;
    step();
    consumer_release(1'b0);
    step();
    producer_acquire(slot_num);
    step();
    check("new producer bank after the abort",
          ref_state[0] == BANK_WRITE || ref_state[1] == BANK_WRITE);
    wr_bus.rel = 1'b1;
    step();
    consumer_acquire(ref_state[0] == BANK_READY ? 1'b0 : 1'b1);
    step();
    consumer_release(ref_state[0] == BANK_READ ? 1'b0 : 1'b1);
    step();
    check("both banks free", ref_state[0] == BANK_FREE && ref_state[1] == BANK_FREE);
  endtask

  // Directed: requests that meet in one cycle
  task automatic test_same_cycle();
    $display("[same cycle] producer release meets consumer acquire, two acquires meet");
    producer_acquire(8'd10);
    step();
    fill_bank(-1);
    wr_bus.rel = 1'b1;
    consumer_acquire(1'b0);
    step();
    check("release not visible in the same cycle", ref_state[0] == BANK_READY);
    boundary_to(8'd11);
    producer_acquire(8'd11);
    consumer_acquire(1'b0);
    step();
    check("consumer got bank 0", ref_state[0] == BANK_READ);
    check("producer got bank 1", ref_state[1] == BANK_WRITE);
    wr_bus.rel = 1'b1;
    consumer_release(1'b0);
    step();
    producer_acquire(8'd11);
    consumer_acquire(1'b1);
    step();
    check("producer got bank 0 while consumer took bank 1",
          ref_state[0] == BANK_WRITE && ref_state[1] == BANK_READ);
    wr_bus.rel = 1'b1;
    consumer_release(1'b1);
    step();
  endtask

  // Directed: expiry at s+2 across the slot-number wrap
  task automatic test_expiry_wrap();
    int expired_before;
    $display("[expiry] READY and WRITE banks of slot 254 expire at boundary 0");
    consumer_acquire(1'b0);
    step();
    consumer_release(1'b0);
    step();
    boundary_to(8'd254);
    step();
    producer_acquire(8'd254);
    step();
    fill_bank(-1);
    wr_bus.rel = 1'b1;
    step();
    producer_acquire(8'd254);
    step();
    check("one READY and one WRITE bank of slot 254",
          ref_state[0] == BANK_READY && ref_state[1] == BANK_WRITE);
    boundary_to(8'd255);
    step();
    check("nothing expires at boundary 255",
          ref_state[0] == BANK_READY && ref_state[1] == BANK_WRITE);
    expired_before = expired_events;
    boundary_to(8'd0);
    consumer_acquire(1'b0);
    step();
    check("both banks FREE after boundary 0",
          ref_state[0] == BANK_FREE && ref_state[1] == BANK_FREE);
    check("expiry counted", expired_events == expired_before + 1);
    producer_acquire(8'd254);
    step();
    check("stale acquire refused", ref_state[0] == BANK_FREE && ref_state[1] == BANK_FREE);
    producer_acquire(8'd255);
    step();
    check("previous-slot acquire granted", ref_state[0] == BANK_WRITE);
    wr_bus.rel = 1'b1;
    step();
  endtask

  // Directed: a bank held in READ when it expires
  task automatic test_expiry_read();
    $display("[expiry] bank of slot 255 held in READ at boundary 1");
    consumer_acquire(1'b0);
    step();
    boundary_to(8'd1);
    step();
    check("READ bank kept", ref_state[0] == BANK_READ);
    check("READ bank marked expired", ref_expired[0]);
    read_bank(1'b0);
    consumer_acquire(1'b0);
    step();
    check("expired bank not granted", ref_state[0] == BANK_READ && ref_expired[0]);
    consumer_release(1'b0);
    step();
    check("released expired bank FREE", ref_state[0] == BANK_FREE && !ref_expired[0]);
    producer_acquire(8'd1);
    step();
    check("freed bank reacquired clean", ref_state[0] == BANK_WRITE && !ref_expired[0]);
    wr_bus.rel = 1'b1;
    step();
    consumer_acquire(1'b0);
    step();
    consumer_release(1'b0);
    step();
  endtask

  // Random requests that keep to the protocol
  task automatic test_random();
    logic [SLOT_W-1:0] slot_num;
    int held_read[$];
    $display("[random] %0d cycles of random requests against the reference", RANDOM_CYCLES);
    slot_num = cfg_bus.cur.slot;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      int write_b;
      write_b = -1;
      for (int b = 0; b < 2; b++) begin
        if (ref_state[b] == BANK_WRITE) write_b = b;
      end

      // Slot boundary, mostly advancing by one, sometimes jumping
      if ($urandom_range(0, 59) == 0) begin
        slot_num = slot_num + (($urandom_range(0, 9) == 0) ? 8'($urandom_range(2, 200)) : 8'd1);
        boundary_to(slot_num);
      end

      // Abort now and then, with whatever else happens in that cycle
      if ($urandom_range(0, 99) == 0) abort_start = 1'b1;

      // Producer side
      if (write_b < 0) begin
        if ($urandom_range(0, 3) == 0) begin
          producer_acquire(slot_num - 8'($urandom_range(0, 2)));
        end
      end else begin
        case ($urandom_range(
            0, 9
        ))
          0: wr_bus.rel = 1'b1;
          1, 2, 3, 4:
          write_granule_part(GIDX_W'($urandom_range(0, NRB_MAX - 1)), 1'($urandom_range(0, WORDS - 1
                             )), 1'b0);
          5, 6: write_granule_part(GIDX_W'($urandom_range(0, NRB_MAX - 1)), 1'b0, 1'b1);
          default: ;
        endcase
      end

      // Consumer side
      begin
        logic pick;
        pick = 1'($urandom_range(0, 1));
        case ($urandom_range(
            0, 7
        ))
          0, 1: begin
            consumer_acquire(pick);
          end
          2: begin
            if (ref_state[pick] == BANK_READ) begin
              consumer_release(pick);
            end
          end
          default: begin
            if (ref_state[pick] == BANK_READ) begin
              bank_bus.rd_en   = 1'b1;
              bank_bus.rd_bank = pick;
              bank_bus.rd_gidx = GIDX_W'($urandom_range(0, NRB_MAX - 1));
              bank_bus.rd_word = 1'($urandom_range(0, WORDS - 1));
            end
          end
        endcase
      end
      step();
    end
    $display("[random] producer grants %0d, consumer grants %0d, expiries %0d, losses %0d",
             prod_grants, cons_grants, expired_events, lost_events);
    check("random run exercised grants, expiry, loss and abort",
          prod_grants > 100 && cons_grants > 100 && expired_events > 10 && lost_events > 10
          && aborts > 10);
  endtask

  // Reset in the middle of traffic, with both sides requesting
  task automatic test_reset();
    $display("[reset] reset with one bank READ and one WRITE, requests held high");
    release_read_banks();
    if (ref_state[0] == BANK_WRITE || ref_state[1] == BANK_WRITE) begin
      wr_bus.rel = 1'b1;
      step();
    end
    boundary_to(cfg_bus.cur.slot + 8'd1);
    step();
    boundary_to(cfg_bus.cur.slot + 8'd1);
    step();
    check("both banks FREE two boundaries later",
          ref_state[0] == BANK_FREE && ref_state[1] == BANK_FREE);
    producer_acquire(cfg_bus.cur.slot);
    step();
    wr_bus.rel = 1'b1;
    step();
    consumer_acquire(1'b0);
    step();
    producer_acquire(cfg_bus.cur.slot);
    step();
    check("one bank READ and one WRITE before the reset",
          (ref_state[0] == BANK_READ && ref_state[1] == BANK_WRITE) ||
          (ref_state[1] == BANK_READ && ref_state[0] == BANK_WRITE));
    #1;
    rst_n = 1'b0;
    for (int i = 0; i < 3; i++) begin
      producer_acquire(cfg_bus.cur.slot);
      consumer_acquire(1'(i % 2));
      #1;
      check("no producer grant in reset", !wr_bus.acq_gnt);
      check("no consumer grant in reset", !bank_bus.acq_gnt);
      check("no loss reported in reset", !wr_bus.lost);
      @(posedge clk);
      cycle++;
    end
    #1;
    rst_n = 1'b1;
    idle_inputs();
    for (int b = 0; b < 2; b++) begin
      check("bank FREE after reset", bank_bus.state[b] == 2'(BANK_FREE));
      check("expired clear after reset", !bank_bus.expired[b]);
      ref_state[b]   = BANK_FREE;
      ref_expired[b] = 1'b0;
      for (int g = 0; g < NRB_MAX; g++) ref_present[b][g] = 1'b0;
    end
    read_pipe[0].valid = 1'b0;
    read_pipe[1].valid = 1'b0;

    // Acquire in the first cycle after reset
    producer_acquire(cfg_bus.cur.slot);
    step();
    check("acquire in the first cycle after reset", ref_state[0] == BANK_WRITE);
    fill_bank(-1);
    wr_bus.rel = 1'b1;
    step();
    consumer_acquire(1'b0);
    step();
    read_bank(1'b0);
    consumer_release(1'b0);
    step();
  endtask

  initial begin
    void'($urandom(32'd20260101));
    idle_inputs();
    cfg_bus.cur.valid = 1'b0;
    cfg_bus.cur.slot  = '0;
    cfg_bus.cur.epoch = '0;
    for (int b = 0; b < 2; b++) begin
      ref_state[b] = BANK_FREE;
      ref_expired[b] = 1'b0;
      ref_slot[b] = '0;
      ref_epoch[b] = '0;
      for (int g = 0; g < NRB_MAX; g++) begin
        ref_present[b][g] = 1'b0;
        for (int w = 0; w < WORDS; w++) ref_written[b][g][w] = 1'b0;
      end
    end
    read_pipe[0].valid = 1'b0;
    read_pipe[1].valid = 1'b0;

    // Reset, with a request held high to show nothing is granted
    rst_n = 1'b0;
    wr_bus.acq_req = 1'b1;
    bank_bus.acq_req = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    check("no grant in reset", !wr_bus.acq_gnt && !bank_bus.acq_gnt);
    rst_n = 1'b1;
    idle_inputs();
    @(posedge clk);

    test_handshake();
    test_same_cycle();
    test_expiry_wrap();
    test_expiry_read();
    test_abort();
    test_random();
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_wbank failed");
    end
    $finish;
  end

endmodule
