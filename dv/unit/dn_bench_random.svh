// Random numbers of one bench build

// Include this inside a bench module with a SEED parameter. Each build draws its own
// xorshift sequence, so several builds in one simulation leave each other's stimulus alone.

  logic [31:0] rng = SEED;

  function automatic logic [31:0] rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction
