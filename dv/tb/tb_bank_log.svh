// Weight banks seen becoming ready inside the block

class tb_bank_log;
  static int slot[$];
  static longint cycle[$];

  static function void ready(int slot_num, longint at);
    slot.push_back(slot_num);
    cycle.push_back(at);
  endfunction

  static function void clear();
    slot.delete();
    cycle.delete();
  endfunction

  // First cycle at or after a given one in which a bank of the slot reads ready, or -1
  static function longint ready_cycle(int slot_num, longint after);
    foreach (slot[i]) if (slot[i] == slot_num && cycle[i] >= after) return cycle[i];
    return -1;
  endfunction
endclass
