package sched_dma_tb_pkg;

  // flash contents and error map as functions of the byte address, so the
  // expected words do not depend on how the read master splits a request
  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [31:0] flash_word(input logic [63:0] salt, input logic [31:0] addr);
    logic [63:0] h;
    h = mix(salt ^ {32'h0, addr[31:2], 2'b00});
    return h[31:0];
  endfunction

  // beats with an error response, err_permille of them, half SLVERR and half DECERR
  function automatic logic [1:0] flash_resp(input logic [63:0] salt, input logic [31:0] beat_addr,
                                            input int unsigned err_permille);
    logic [63:0] h;
    h = mix((salt ^ 64'h0E44_0000_0000_0000) ^ {32'h0, beat_addr});
    if ((32'(h[41:32]) % 32'd1000) < err_permille) begin
      return h[50] ? 2'b11 : 2'b10;
    end
    return 2'b00;
  endfunction

endpackage
