module cpn_crc32
  import cpn_pkg::*;
(
    input  logic [WordW-1:0] crc_i,
    input  logic [WordW-1:0] word_i,
    output logic [WordW-1:0] crc_o
);

  typedef logic [WordW-1:0][WordW-1:0] matrix_t;

  // The step is linear in crc_i ^ word_i, so every result bit is one balanced
  // xor tree over a row of a constant matrix.
  /* verilator coverage_off */  // constant function, runs at elaboration only
  function automatic matrix_t step_matrix();
    matrix_t             rows;
    logic    [WordW-1:0] column;
    rows = '0;
    for (int unsigned j = 0; j < WordW; j++) begin
      column = crc32_word(WordW'(1) << j, '0);
      for (int unsigned i = 0; i < WordW; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction
  /* verilator coverage_on */

  localparam matrix_t StepMatrix = step_matrix();

  logic [WordW-1:0] mixed;

  assign mixed = crc_i ^ word_i;

  for (genvar i = 0; i < WordW; i++) begin : g_bit
    assign crc_o[i] = ^(mixed & StepMatrix[i]);
  end

endmodule
