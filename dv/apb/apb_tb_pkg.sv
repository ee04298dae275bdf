package apb_tb_pkg;

  localparam logic [31:0] SyncWord = 32'hF4C35A96;

  localparam logic [2:0] TypeConfig = 3'd1;
  localparam logic [2:0] TypeData = 3'd2;

  // header check code, polynomial 0x07 over bits 31:8, msb first
  function automatic logic [7:0] crc8_header(logic [31:0] header);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 31; i >= 8; i--) begin
      logic feedback;
      feedback = crc[7] ^ header[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32_words(logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int i = 31; i >= 0; i--) begin
        logic feedback;
        feedback = crc[31] ^ words[w][i];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc ^= 32'h04C1_1DB7;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] with_check(logic [31:0] header);
    return {header[31:8], crc8_header(header)};
  endfunction

  function automatic logic [31:0] data_header(logic [3:0] epoch, int unsigned frame_words,
                                              int unsigned frames);
    logic [31:0] header;
    header = '0;
    header[31:29] = TypeData;
    header[28:25] = epoch;
    header[24:16] = 9'(frame_words - 1);
    header[15:8] = 8'(frames);
    return with_check(header);
  endfunction

  // CONFIG packet with no records, so every core is off
  function automatic void config_packet(logic [3:0] epoch, int unsigned frame_words,
                                        bit bad_crc, ref logic [31:0] words[$]);
    logic [31:0] header;
    logic [31:0] global_word;
    logic [31:0] covered[$];
    header = '0;
    header[31:29] = TypeConfig;
    header[28:25] = epoch;
    header = with_check(header);
    global_word = 32'(frame_words - 1);
    covered = {header, global_word};
    words = {header, global_word, crc32_words(covered) ^ (bad_crc ? 32'h1 : 32'h0)};
  endfunction

endpackage
