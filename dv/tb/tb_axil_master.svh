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
