// The sequencer acts on mask_reload only for a shift word it takes, so the
// field is shown only while word_valid_o is high and last is low. Its RTL
// gates every use of the field with the handshake. The field also reaches
// ring_clear_o in other cycles, but the decompressor reads the clear only
// with a ring step, which needs a taken word.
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

    output core_word_t word_o,
    output logic       word_valid_o,
    input  logic       word_ready_i,
    input  logic       word_credit_i,

    output logic                       busy_o,
    output logic [AssemblerCountW-1:0] bits_o
);

  core_word_t word;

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
      .word_valid_o (word_valid_o),
      .word_ready_i (word_ready_i),
      .word_credit_i(word_credit_i),
      .busy_o       (busy_o),
      .bits_o       (bits_o)
  );

  always_comb begin
    word_o = word;
    word_o.mask_reload = word.mask_reload && word_valid_o && !word.last;
  end

endmodule
