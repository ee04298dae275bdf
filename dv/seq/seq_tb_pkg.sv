package seq_tb_pkg;

  import cpn_pkg::*;

  localparam int unsigned QueueEntries = 8;
  localparam longint RespLatency = 4;
  localparam longint FailLatency = 3;

  typedef logic [ChainLen-1:0] chain_t;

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

  function automatic int unsigned word_width(mode_e mode);
    return (mode == ModeCompare) ? CompareWordBits : StreamWordBits;
  endfunction

  function automatic int unsigned pattern_mask_words(mode_e mode, bit mask_reload);
    return mask_reload ? mask_words(mode) : 0;
  endfunction

  // ring generator step of the per-core stream format
  function automatic logic [RingW-1:0] ring_next(logic [RingW-1:0] ring,
                                                 logic [NumChannels-1:0] channels);
    logic [RingW-1:0] next;
    next[0] = ring[RingW-1];
    for (int i = 1; i < RingW; i++) begin
      next[i] = ring[i-1] ^ (ring[RingW-1] & cpn_ring_table_pkg::FeedbackMask[i]);
    end
    for (int k = 0; k < NumChannels; k++) begin
      if (channels[k]) next[cpn_ring_table_pkg::InjectPos[k]] = !next[cpn_ring_table_pkg::InjectPos[k]];
    end
    return next;
  endfunction

  function automatic logic [NumChains-1:0] phase_shift(logic [RingW-1:0] ring);
    logic [NumChains-1:0] inputs;
    for (int i = 0; i < NumChains; i++) begin
      inputs[i] = ring[cpn_ring_table_pkg::PhaseTap[i][0]] ^ ring[cpn_ring_table_pkg::PhaseTap[i][1]]
          ^ ring[cpn_ring_table_pkg::PhaseTap[i][2]];
    end
    return inputs;
  endfunction

  // one functional pulse of the stand-in tile, a rotate with a per-chain key
  // and one bit from the neighbouring chain
  function automatic chain_t capture_pulse(chain_t self, chain_t neighbour, chain_t key);
    return {self[ChainLen-2:0], self[ChainLen-1]} ^ key ^ {{(ChainLen - 1) {1'b0}}, neighbour[0]};
  endfunction

endpackage
