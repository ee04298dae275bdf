package cpn_node_pkg;

  import cpn_pkg::*;

  // bit positions within one 32-bit word
  localparam int unsigned WordBitW = $clog2(WordW);
  localparam int unsigned BitCountW = $clog2(WordW + 1);

  // shift-word assembler
  localparam int unsigned AssemblerW = 128;
  localparam int unsigned AssemblerCountW = $clog2(AssemblerW + 1);

  // response disassembler
  localparam int unsigned RespStoreW = 128;
  localparam int unsigned RespPtrW = $clog2(RespStoreW);
  localparam int unsigned RespCountW = $clog2(RespStoreW + 1);

  // shift words given to the sequencer and not yet answered
  localparam int unsigned MaxOutstanding = 8;

  // sequencer answer time the node is built for
  localparam int unsigned SeqLatency = 4;

  // the field of the node's own core in frame word and bit coordinates
  typedef struct packed {
    logic [FrameLenW-1:0] first_word;
    logic [WordBitW-1:0]  first_bit;
    logic [FrameLenW-1:0] last_word;
    logic [WordBitW-1:0]  last_bit;
  } field_span_t;

  // change of the core's shift-word attributes, carried with a DATA header
  typedef struct packed {
    logic  valid;
    logic  marker;
    logic  restart;
    mode_e mode;
    logic  mask_reload;
  } segment_switch_t;

  // word queue entry
  typedef struct packed {
    beat_t                beat;
    logic [WordBitW-1:0]  lo;
    logic [WordBitW-1:0]  hi;
    logic [BitCountW-1:0] count;
  } queue_entry_t;

endpackage
