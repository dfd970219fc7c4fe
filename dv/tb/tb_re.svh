// Samples of one resource element

class tb_re;
  int y[64];
endclass
