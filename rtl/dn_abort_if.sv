// Datapath abort

interface dn_abort_if;
  import dn_pkg::*;

  localparam int HELD_W = 6;

  // Request in the accept cycle, start one cycle later
  logic req;
  logic start;
  logic gen;

  // Slot contexts ended by an abort
  logic cur_aborted;
  logic prev_aborted;

  // Drain tracking
  logic rx_old;
  logic [HELD_W-1:0] eq_held;
  logic done;

  modport cfg(output req, input done);

  modport slot(input req, output start, output gen, output cur_aborted, output prev_aborted);

  modport hin(input start, input cur_aborted, input prev_aborted);

  modport wbank(input start);

  modport rx(input start, input gen, input cur_aborted, input prev_aborted, output rx_old);

  modport eq(input start, output eq_held);

  modport out(input start, input rx_old, input eq_held, output done);
endinterface
