// RE waiting for its output beat

class tb_re_item;
  tb_slot_rec rec;
  int slot_tag;
  int sym;
  int src_epoch;
  int sc;
  int alloc;
  int pos;
  longint sym_start;
  longint accepted;
  longint buffered_at = -1;
  bit aborted;
  bit truncated;
  bit carried_last;
  int active_epoch;
  tb_re re;
endclass
