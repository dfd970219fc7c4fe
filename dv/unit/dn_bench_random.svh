// Random numbers of one bench build

// Included inside a bench module with a SEED parameter. Each build draws its own xorshift
// sequence, so that several builds in one simulation do not disturb each other's stimulus.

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
