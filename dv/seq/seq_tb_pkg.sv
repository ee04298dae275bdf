package seq_tb_pkg;

  import cpn_pkg::*;

  localparam int unsigned QueueEntries = 8;
  localparam longint RespLatency = 4;
  localparam longint FailLatency = 3;

  typedef logic [ChainLen-1:0] chain_t;

  typedef cpn_prng_pkg::prng prng;

  function automatic int unsigned word_width(mode_e mode);
    return (mode == ModeCompare) ? CompareWordBits : StreamWordBits;
  endfunction

  function automatic int unsigned pattern_mask_words(mode_e mode, bit mask_reload);
    return mask_reload ? mask_words(mode) : 0;
  endfunction

  // chain inputs of the phase shifter, from the reference model
  function automatic logic [NumChains-1:0] phase_shift(logic [RingW-1:0] ring);
    logic [NumChains-1:0] inputs;
    for (int i = 0; i < NumChains; i++) begin
      inputs[i] = cpn_model_pkg::phase_bit(ring, i);
    end
    return inputs;
  endfunction

  // one functional pulse of the stand-in tile, a rotate with a per-chain key
  // and one bit from the neighbouring chain
  function automatic chain_t capture_pulse(chain_t self, chain_t neighbour, chain_t key);
    return {self[ChainLen-2:0], self[ChainLen-1]} ^ key ^ {{(ChainLen - 1) {1'b0}}, neighbour[0]};
  endfunction

endpackage
