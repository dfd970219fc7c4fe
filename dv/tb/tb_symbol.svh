// Sample symbol

class tb_symbol;
  int slot_tag;
  int sym;
  int epoch;
  int truncate_at;
  bit open_end;
  tb_re re[$];

  function new(int slot_tag, int sym, int epoch);
    this.slot_tag = slot_tag;
    this.sym = sym;
    this.epoch = epoch;
    truncate_at = -1;
    open_end = 1'b0;
  endfunction

  function logic [15:0] user();
    return {4'(epoch), 4'(sym), 8'(slot_tag)};
  endfunction
endclass
