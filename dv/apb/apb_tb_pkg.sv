package apb_tb_pkg;

  localparam logic [31:0] SyncWord = 32'hF4C35A96;

  localparam logic [2:0] TypeConfig = 3'd1;
  localparam logic [2:0] TypeData = 3'd2;

  // register offsets
  localparam logic [12:0] AddrId = 13'h000;
  localparam logic [12:0] AddrCtrl = 13'h004;
  localparam logic [12:0] AddrWidth = 13'h008;
  localparam logic [12:0] AddrErr = 13'h00C;
  localparam logic [12:0] AddrIrqEn = 13'h010;
  localparam logic [12:0] AddrStaleCnt = 13'h014;
  localparam logic [12:0] AddrCrcCnt = 13'h018;
  localparam logic [12:0] AddrEpoch = 13'h01C;
  localparam logic [12:0] CoreBase = 13'h400;
  localparam logic [12:0] CoreStride = 13'h100;
  localparam logic [12:0] CoreStatusOffset = 13'h000;
  localparam logic [12:0] CoreSettleOffset = 13'h004;

  // error bits
  localparam int unsigned ErrHeader = 0;
  localparam int unsigned ErrCrc = 1;
  localparam int unsigned ErrCfgReject = 2;
  localparam int unsigned ErrCfgEpoch = 3;
  localparam int unsigned ErrStale = 4;
  localparam int unsigned ErrLayoutMismatch = 5;
  localparam int unsigned ErrDisagree = 6;
  localparam int unsigned ErrCore = 7;

  localparam logic [31:0] IdCode = 32'hC0E5_0000;
  localparam logic [31:0] IdVersion = 32'h0000_0100;

  function automatic logic [12:0] core_status_addr(int unsigned core);
    return CoreBase + CoreStride * core + CoreStatusOffset;
  endfunction

  function automatic logic [12:0] core_settle_addr(int unsigned core);
    return CoreBase + CoreStride * core + CoreSettleOffset;
  endfunction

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

  class reg_model;
    int unsigned num_cores;
    logic [1:0] lanes;
    logic [6:0] err;
    logic layout_lost;
    logic [11:0] irq_en;
    logic [15:0] stale_count;
    logic [15:0] crc_count;
    logic [12:0] epoch;
    logic [3:0] settle[];
    logic [3:1] core_err[];

    function new(int unsigned num_cores);
      this.num_cores = num_cores;
      settle = new[num_cores];
      core_err = new[num_cores];
      reset();
    endfunction

    function void reset();
      lanes = 2'd2;
      err = '0;
      layout_lost = 1'b0;
      irq_en = '0;
      stale_count = '0;
      crc_count = '0;
      epoch = '0;
      foreach (settle[c]) settle[c] = 4'd2;
      foreach (core_err[c]) core_err[c] = '0;
    endfunction

    function bit is_core(logic [12:0] addr, output int unsigned core, output logic [7:0] offset);
      core = (addr - CoreBase) / CoreStride;
      offset = addr[7:0];
      return addr >= CoreBase;
    endfunction

    function bit mapped(logic [12:0] addr);
      int unsigned core;
      logic [7:0] offset;
      if (addr[1:0] != 2'b00) return 0;
      if (is_core(addr, core, offset)) begin
        return core < num_cores && (offset == CoreStatusOffset || offset == CoreSettleOffset ||
                                    run_register(addr));
      end
      return addr <= AddrEpoch || run_register(addr);
    endfunction

    // the configuration staging group and the LBIST, diagnosis and mask
    // registers of a core window, which this bench does not model and never
    // accesses
    function bit run_register(logic [12:0] addr);
      int unsigned core;
      logic [7:0] offset;
      if (addr[1:0] != 2'b00) return 0;
      if (addr >= 13'h100 && addr <= 13'h10C) return 1;
      if (addr >= 13'h140 && addr < 13'h140 + 13'(4 * num_cores)) return 1;
      if (!is_core(addr, core, offset) || core >= num_cores) return 0;
      return (offset >= 8'h08 && offset <= 8'h4C) || (offset >= 8'h60 && offset <= 8'h7C);
    endfunction

    function logic [31:0] read(logic [12:0] addr);
      int unsigned core;
      logic [7:0] offset;
      if (!mapped(addr)) return '0;
      if (is_core(addr, core, offset)) begin
        if (offset == CoreStatusOffset) return {28'h0, core_err[core], 1'b0};
        return {28'h0, settle[core]};
      end
      case (addr)
        AddrId: return IdCode | IdVersion | 32'(num_cores);
        AddrCtrl: return '0;
        AddrWidth: return {30'h0, lanes};
        AddrErr: return {20'h0, layout_lost, 3'h0, core_error(), err};
        AddrIrqEn: return {20'h0, irq_en};
        AddrStaleCnt: return {16'h0, stale_count};
        AddrCrcCnt: return {16'h0, crc_count};
        AddrEpoch: return {19'h0, epoch};
        default: return '0;
      endcase
    endfunction

    function logic [31:0] reset_value(logic [12:0] addr);
      reg_model fresh;
      fresh = new(num_cores);
      return fresh.read(addr);
    endfunction

    // returns 1 when the access must end with an error
    function bit expect_error(bit write, logic [12:0] addr, logic [31:0] data);
      if (!mapped(addr)) return 1;
      return write && addr == AddrWidth && data[1:0] == 2'd3;
    endfunction

    function void write(logic [12:0] addr, logic [31:0] data);
      int unsigned core;
      logic [7:0] offset;
      if (expect_error(1'b1, addr, data)) return;
      if (is_core(addr, core, offset)) begin
        if (offset == CoreStatusOffset) core_err[core] &= ~data[3:1];
        else settle[core] = data[3:0];
        return;
      end
      case (addr)
        AddrCtrl: begin
          if (data[0]) begin
            stale_count = '0;
            crc_count = '0;
          end
        end
        AddrWidth: lanes = data[1:0];
        AddrErr: begin
          err &= ~data[6:0];
          if (data[11]) layout_lost = 1'b0;
        end
        AddrIrqEn: irq_en = data[11:0];
        default: ;
      endcase
    endfunction

    function logic core_error();
      foreach (core_err[c]) if (core_err[c] != '0) return 1'b1;
      return 1'b0;
    endfunction

    function logic irq();
      return |({core_error(), err} & irq_en[7:0]) || (layout_lost && irq_en[11]);
    endfunction

    function void stale_event();
      err[ErrStale] = 1'b1;
      if (stale_count != 16'hFFFF) stale_count++;
    endfunction

    function void crc_event();
      err[ErrCrc] = 1'b1;
      if (crc_count != 16'hFFFF) crc_count++;
    endfunction

    function void mapped_addresses(ref logic [12:0] list[$]);
      list = {AddrId, AddrCtrl, AddrWidth, AddrErr, AddrIrqEn, AddrStaleCnt, AddrCrcCnt, AddrEpoch};
      for (int unsigned c = 0; c < num_cores; c++) begin
        list.push_back(core_status_addr(c));
        list.push_back(core_settle_addr(c));
      end
    endfunction
  endclass

endpackage
