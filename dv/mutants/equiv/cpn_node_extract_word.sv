// The sequencer reads a core word only while word_valid_o is high, and it
// never reads mask_reload of an end marker, so the word is compared in those
// cycles and without that field of a marker. The valid and the word leave as
// one port, so the equivalence check does not cut the circuit at the valid.
module cpn_node_extract_word
  import cpn_pkg::*;
  import cpn_node_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  beat_t           beat_i,
    input  logic            valid_i,
    output logic            ready_o,
    input  logic            process_i,
    input  field_span_t     span_i,
    input  segment_switch_t switch_i,

    output queue_entry_t entry_o,
    output logic         entry_valid_o,
    input  logic         entry_ready_i,

    output logic [$bits(core_word_t):0] word_o,
    input  logic       word_ready_i,
    input  logic       word_credit_i,

    output logic                       busy_o,
    output logic [AssemblerCountW-1:0] bits_o
);

  core_word_t word;
  core_word_t seen;
  logic       word_valid;

  cpn_node_extract u_extract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (beat_i),
      .valid_i      (valid_i),
      .ready_o      (ready_o),
      .process_i    (process_i),
      .span_i       (span_i),
      .switch_i     (switch_i),
      .entry_o      (entry_o),
      .entry_valid_o(entry_valid_o),
      .entry_ready_i(entry_ready_i),
      .word_o       (word),
      .word_valid_o (word_valid),
      .word_ready_i (word_ready_i),
      .word_credit_i(word_credit_i),
      .busy_o       (busy_o),
      .bits_o       (bits_o)
  );

  always_comb begin
    seen = '0;
    if (word_valid) begin
      seen = word;
      seen.mask_reload = word.mask_reload && !word.last;
    end
  end

  assign word_o = {word_valid, seen};

endmodule
