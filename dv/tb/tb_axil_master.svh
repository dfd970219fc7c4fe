// AXI4-Lite master

class tb_axil_master;
  virtual tb_axil_if vif;
  tb_run_state state;
  longint last_write_cycle;
  longint last_read_cycle;
  int unsigned max_delay = 3;
  bit scramble;

  function new(virtual tb_axil_if vif, tb_run_state state);
    this.vif   = vif;
    this.state = state;
    scramble   = $test$plusargs("axil_scramble");
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endfunction

  // Order 0 sends AW and W together, 1 AW first, 2 W first, -1 picks at random
  task write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
             input int order = -1, input logic [3:0] strb = 4'hF);
    int aw_delay, w_delay;
    longint aw_cycle, w_cycle;

    if (order < 0) order = $urandom_range(2);
    aw_delay = (order == 2) ? 1 + $urandom_range(max_delay) : 0;
    w_delay = (order == 1) ? 1 + $urandom_range(max_delay) : 0;
    resp = 2'b11;

    fork
      begin
        repeat (aw_delay) @(posedge vif.clk);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        do @(posedge vif.clk); while (!vif.awready && !state.in_reset);
        aw_cycle = state.cycle();
        vif.awvalid <= 1'b0;

        // Drive another address once AWVALID is low, which AXI4-Lite allows
        if (scramble) vif.awaddr <= 12'($urandom);
      end
      begin
        repeat (w_delay) @(posedge vif.clk);
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        do @(posedge vif.clk); while (!vif.wready && !state.in_reset);
        w_cycle = state.cycle();
        vif.wvalid <= 1'b0;
        if (scramble) begin
          vif.wdata <= $urandom;
          vif.wstrb <= 4'($urandom);
        end
      end
    join
    if (state.in_reset) return;
    last_write_cycle = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;

    // Take the response
    vif.bready <= 1'b1;
    do @(posedge vif.clk); while (!vif.bvalid && !state.in_reset);
    resp = vif.bresp;
    vif.bready <= 1'b0;
  endtask

  // Two writes with AW and W together, the second accepted a set number of cycles after the first
  task write_pair(input logic [11:0] first_addr, input logic [31:0] first_data,
                  input logic [1:0] first_resp, input logic [11:0] second_addr,
                  input logic [31:0] second_data, input int gap, output longint first_cycle);
    logic [11:0] addr[2] = '{first_addr, second_addr};
    logic [31:0] data[2] = '{first_data, second_data};
    longint accepted[2];
    logic [1:0] resp[$];
    bit aw_done;
    bit w_done;

    // Offer the second write from the cycle in which it must be accepted
    vif.bready <= 1'b1;
    for (int n = 0; n < 2; n++) begin
      while (n == 1 && state.cycle() + 1 < accepted[0] + gap) begin
        @(posedge vif.clk);
        if (vif.bvalid) resp.push_back(vif.bresp);
      end
      vif.awvalid <= 1'b1;
      vif.awaddr  <= addr[n];
      vif.wvalid  <= 1'b1;
      vif.wdata   <= data[n];
      vif.wstrb   <= 4'hF;
      aw_done = 1'b0;
      w_done  = 1'b0;
      do begin
        @(posedge vif.clk);
        if (vif.bvalid) resp.push_back(vif.bresp);
        if (vif.awready && !aw_done) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wready && !w_done) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
      end while (!(aw_done && w_done));
      accepted[n] = state.cycle();
    end

    // Take both responses
    while (resp.size() < 2) begin
      @(posedge vif.clk);
      if (vif.bvalid) resp.push_back(vif.bresp);
    end
    vif.bready <= 1'b0;
    first_cycle = accepted[0];
    state.check(
        accepted[1] == accepted[0] + gap, $sformatf(
        "writes accepted in cycles %0d and %0d, aimed %0d apart", accepted[0], accepted[1], gap));
    state.check(resp[0] == first_resp && resp[1] == AXI_OKAY, $sformatf(
                "back-to-back writes got bresp %0d and %0d", resp[0], resp[1]));
  endtask

  // Writes with AW and W together, write n accepted in cycle first + n
  task write_run(input logic [11:0] addr[$], input logic [31:0] data[$], input longint first,
                 output logic [1:0] resp[$]);
    bit aw_done;
    bit w_done;

    resp.delete();
    state.check(state.cycle() < first, $sformatf(
                "no time left to place a write in cycle %0d, now %0d", first, state.cycle()));
    vif.bready <= 1'b1;
    while (state.cycle() + 1 < first) @(posedge vif.clk);

    // Offer each write from the cycle in which it must be accepted
    foreach (addr[n]) begin
      vif.awvalid <= 1'b1;
      vif.awaddr  <= addr[n];
      vif.wvalid  <= 1'b1;
      vif.wdata   <= data[n];
      vif.wstrb   <= 4'hF;
      aw_done = 1'b0;
      w_done  = 1'b0;
      do begin
        @(posedge vif.clk);
        if (vif.bvalid) resp.push_back(vif.bresp);
        if (vif.awready && !aw_done) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wready && !w_done) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
      end while (!(aw_done && w_done));
      last_write_cycle = state.cycle();
      state.check(last_write_cycle == first + n, $sformatf(
                  "write %0d to 0x%03h accepted in cycle %0d, aimed at %0d",
                  n,
                  addr[n],
                  last_write_cycle,
                  first + n
                  ));
    end

    // Take the remaining responses
    while (resp.size() < addr.size()) begin
      @(posedge vif.clk);
      if (vif.bvalid) resp.push_back(vif.bresp);
    end
    vif.bready <= 1'b0;
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    data = '0;
    resp = 2'b11;
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    do @(posedge vif.clk); while (!vif.arready && !state.in_reset);
    last_read_cycle = state.cycle();
    vif.arvalid <= 1'b0;
    if (scramble) vif.araddr <= 12'($urandom);
    if (state.in_reset) return;

    vif.rready <= 1'b1;
    do @(posedge vif.clk); while (!vif.rvalid && !state.in_reset);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
  endtask

  // Write and insist on an expected response
  task write_check(input logic [11:0] addr, input logic [31:0] data,
                   input logic [1:0] expect_resp = 2'b00, input int order = -1,
                   input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    write(addr, data, resp, order, strb);
    state.check(resp == expect_resp, $sformatf(
                "write 0x%03h = 0x%08h strobe %04b: bresp %0d, expected %0d",
                addr,
                data,
                strb,
                resp,
                expect_resp
                ));
  endtask

  task read_check(input logic [11:0] addr, output logic [31:0] data,
                  input logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    read(addr, data, resp);
    state.check(resp == expect_resp, $sformatf(
                "read 0x%03h: rresp %0d, expected %0d", addr, resp, expect_resp));
  endtask
endclass
