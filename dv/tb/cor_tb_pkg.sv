// Testbench common types

package cor_tb_pkg;

  // Seeded xorshift generator, identical in every simulator
  class cor_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    // Uniform value in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      longint unsigned span;
      span = longint'(high) - longint'(low) + 1;
      return low + int'(next() % span);
    endfunction

    // True with the given percentage
    function bit chance(int unsigned percent);
      return (next() % 100) < longint'(percent);
    endfunction
  endclass

  // Seed from +seed, mixed with a per-component salt
  function automatic longint unsigned plusarg_seed(int unsigned salt);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return {32'(salt), 32'(seed)};
  endfunction

  // Output folder from +outdir
  function automatic string plusarg_outdir();
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    return outdir;
  endfunction

endpackage
