package cpn_prng_pkg;

  // splitmix64, so that a seed gives the same stimulus in every simulator
  class prng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next() % longint'(n));
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      if (hi <= lo) return lo;
      return lo + below(hi - lo + 1);
    endfunction

    function bit percent(int unsigned p);
      return below(100) < p;
    endfunction
  endclass

endpackage
