// Slot and symbol strobe generator

class tb_strobe_gen;
  virtual tb_ctl_if ctl;
  tb_run_state state;
  int sym_cycles;
  int syms_per_slot;
  int slot_num;
  int skip;
  int sym;
  longint next_strobe;
  bit running;

  // Slot numbers of the next boundaries, in place of counting up
  int planned[$];

  // Cycles from the next boundaries to the boundary after each, in place of a whole slot
  int gaps[$];

  function new(virtual tb_ctl_if ctl, tb_run_state state);
    this.ctl = ctl;
    this.state = state;
    sym_cycles = 11880;
    syms_per_slot = 14;
    running = 1'b0;
  endfunction

  function void idle();
    ctl.sym_strobe <= 1'b0;
    ctl.sym_index  <= '0;
    ctl.slot_num   <= '0;
  endfunction

  // Start with a boundary in the given number of cycles
  function void start(int first_slot, int delay);
    slot_num = first_slot - 1;
    sym = syms_per_slot - 1;
    skip = 0;
    next_strobe = state.cycle() + delay;
    running = 1'b1;
  endfunction

  function void stop();
    running = 1'b0;
  endfunction

  // Make the next strobe a slot boundary, a given number of cycles from now
  function void boundary_in(int delay);
    sym = syms_per_slot - 1;
    next_strobe = state.cycle() + delay;
  endfunction

  function longint next_boundary();
    return next_strobe + longint'(syms_per_slot - 1 - sym) * sym_cycles;
  endfunction

  // Drive the strobe for the edge after this one
  task run();
    forever begin
      @(posedge ctl.clk);
      if (running && !state.in_reset && state.cycle() + 1 == next_strobe) begin
        sym = (sym + 1) % syms_per_slot;
        if (sym == 0) begin
          if (planned.size() > 0) begin
            slot_num = planned.pop_front();
          end else begin
            slot_num = (slot_num + 1 + skip) % 256;
          end
          skip = 0;
        end
        ctl.sym_strobe <= 1'b1;
        ctl.sym_index  <= 4'(sym);
        ctl.slot_num   <= 8'(slot_num);
        next_strobe += sym_cycles;

        // Bring the next boundary forward by a planned gap
        if (sym == 0 && gaps.size() > 0) begin
          next_strobe += longint'(gaps.pop_front() - sym_cycles);
          sym = syms_per_slot - 1;
        end
      end else begin
        ctl.sym_strobe <= 1'b0;
      end
    end
  endtask
endclass
