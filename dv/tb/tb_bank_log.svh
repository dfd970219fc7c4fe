// Weight banks seen becoming ready and leaving ready inside the block

class tb_bank_log;
  static int slot[$];
  static longint cycle[$];
  static int left_slot[$];
  static longint left_cycle[$];

  static function void ready(int slot_num, longint at);
    slot.push_back(slot_num);
    cycle.push_back(at);
  endfunction

  static function void left(int slot_num, longint at);
    left_slot.push_back(slot_num);
    left_cycle.push_back(at);
  endfunction

  static function void clear();
    slot.delete();
    cycle.delete();
    left_slot.delete();
    left_cycle.delete();
  endfunction

  // First cycle at or after a given one in which a bank of the slot reads ready, or -1
  static function longint ready_cycle(int slot_num, longint after);
    foreach (slot[i]) if (slot[i] == slot_num && cycle[i] >= after) return cycle[i];
    return -1;
  endfunction

  // First cycle at or after a given one in which a ready bank of the slot no longer reads ready,
  // or -1
  static function longint left_cycle_of(int slot_num, longint after);
    foreach (left_slot[i]) begin
      if (left_slot[i] == slot_num && left_cycle[i] >= after) return left_cycle[i];
    end
    return -1;
  endfunction
endclass
