package reg_model_pkg;

  // global registers
  localparam logic [12:0] AddrId = 13'h000;
  localparam logic [12:0] AddrCtrl = 13'h004;
  localparam logic [12:0] AddrWidth = 13'h008;
  localparam logic [12:0] AddrErr = 13'h00C;
  localparam logic [12:0] AddrIrqEn = 13'h010;
  localparam logic [12:0] AddrStaleCnt = 13'h014;
  localparam logic [12:0] AddrCrcCnt = 13'h018;
  localparam logic [12:0] AddrEpoch = 13'h01C;
  localparam logic [12:0] AddrTimeoutScale = 13'h020;
  localparam logic [12:0] AddrDrainTimeout = 13'h024;
  localparam logic [12:0] AddrIsoTimeout = 13'h028;
  localparam logic [12:0] AddrResetTimeout = 13'h02C;
  localparam logic [12:0] AddrOccTimeout = 13'h030;

  // timeout counts of the top's default parameters, and the smallest count accepted
  localparam int unsigned TimeoutSlots = 4;
  localparam logic [15:0] TimeoutResetCounts[TimeoutSlots] = '{16'd4096, 16'd1024, 16'd1024, 16'd256};
  localparam logic [15:0] TimeoutMinCount = 16'd2;

  // staging group
  localparam logic [12:0] StageFirst = 13'h100;
  localparam logic [12:0] StageLast = 13'h10C;
  localparam logic [12:0] StageRecordBase = 13'h140;

  // core windows
  localparam logic [12:0] CoreBase = 13'h400;
  localparam logic [12:0] CoreStride = 13'h100;
  localparam logic [7:0] CoreStatusOffset = 8'h00;
  localparam logic [7:0] CoreSettleOffset = 8'h04;
  localparam logic [7:0] CoreLbistOffset = 8'h08;
  localparam logic [7:0] CoreLbistCtrlOffset = 8'h08;
  localparam logic [7:0] CorePatternsOffset = 8'h0C;
  localparam logic [7:0] CoreSeedLowOffset = 8'h10;
  localparam logic [7:0] CoreSeedHighOffset = 8'h14;
  localparam logic [7:0] CoreExpectedLowOffset = 8'h18;
  localparam logic [7:0] CoreExpectedHighOffset = 8'h1C;
  localparam logic [7:0] CoreDiagCtrlOffset = 8'h28;
  localparam logic [7:0] CoreHoleStart = 8'h50;
  localparam logic [7:0] CoreMaskOffset = 8'h60;
  localparam logic [7:0] CoreMaskEnd = 8'h80;
  localparam int unsigned CoreWords = 32;

  // ERR bits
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

  function automatic logic [12:0] core_addr(int unsigned core, logic [7:0] offset);
    return 13'(int'(CoreBase) + int'(CoreStride) * core + int'(offset));
  endfunction

  function automatic logic [12:0] core_status_addr(int unsigned core);
    return core_addr(core, CoreStatusOffset);
  endfunction

  function automatic logic [12:0] core_settle_addr(int unsigned core);
    return core_addr(core, CoreSettleOffset);
  endfunction

  // Register file as seen by either port. The staging group is mapped but not
  // modelled, and no bench accesses it. Every core stays idle and no LBIST run
  // or diagnosis is started, so the run registers are plain storage and no
  // write is refused for ownership.
  class reg_model;
    int unsigned num_cores;
    logic [1:0] lanes;
    logic [6:0] err;
    logic layout_lost;
    logic [13:0] irq_en;
    logic [1:0] timeout_scale;
    logic [15:0] timeout_count[TimeoutSlots];
    logic [15:0] stale_count;
    logic [15:0] crc_count;
    logic [12:0] epoch;
    logic [3:0] settle[];
    logic [3:1] core_err[];
    logic [31:0] core_words[][CoreWords];

    function new(int unsigned num_cores);
      this.num_cores = num_cores;
      settle = new[num_cores];
      core_err = new[num_cores];
      core_words = new[num_cores];
      reset();
    endfunction

    function void reset();
      lanes = 2'd2;
      err = '0;
      layout_lost = 1'b0;
      irq_en = '0;
      timeout_scale = '0;
      foreach (timeout_count[slot]) timeout_count[slot] = TimeoutResetCounts[slot];
      stale_count = '0;
      crc_count = '0;
      epoch = '0;
      foreach (settle[c]) settle[c] = 4'd2;
      foreach (core_err[c]) core_err[c] = '0;
      foreach (core_words[c, word]) core_words[c][word] = word >= int'(CoreMaskOffset) / 4 ? '1 : '0;
    endfunction

    function bit in_core(logic [12:0] addr, output int unsigned core);
      core = (int'(addr) - int'(CoreBase)) / int'(CoreStride);
      return addr >= CoreBase;
    endfunction

    function bit staging(logic [12:0] addr);
      if (addr[1:0] != 2'b00) return 0;
      if (addr >= StageFirst && addr <= StageLast) return 1;
      return addr >= StageRecordBase && addr < StageRecordBase + 13'(4 * num_cores);
    endfunction

    function bit mapped(logic [12:0] addr);
      int unsigned core;
      if (addr[1:0] != 2'b00) return 0;
      if (in_core(addr, core)) begin
        return core < num_cores && (addr[7:0] < CoreHoleStart || (addr[7:0] >= CoreMaskOffset &&
                                                                   addr[7:0] < CoreMaskEnd));
      end
      return addr <= AddrOccTimeout || staging(addr);
    endfunction

    function bit timeout_count_register(logic [12:0] addr, output int unsigned slot);
      slot = (int'(addr) - int'(AddrDrainTimeout)) / 4;
      return addr[1:0] == 2'b00 && addr >= AddrDrainTimeout && addr <= AddrOccTimeout;
    endfunction

    // the staging group and the LBIST, diagnosis and mask registers of a core
    function bit run_register(logic [12:0] addr);
      int unsigned core;
      if (!mapped(addr)) return 0;
      if (!in_core(addr, core)) return staging(addr);
      return addr[7:0] >= CoreLbistOffset;
    endfunction

    // bits that a write stores, zero for registers that hold nothing
    function logic [31:0] stored_bits(logic [12:0] addr);
      int unsigned core;
      int unsigned slot;
      if (!mapped(addr) || staging(addr)) return '0;
      if (timeout_count_register(addr, slot)) return 32'hFFFF;
      if (in_core(addr, core)) begin
        case (addr[7:0])
          CoreSettleOffset: return 32'hF;
          CorePatternsOffset, CoreSeedHighOffset: return 32'hFFFF;
          CoreSeedLowOffset, CoreExpectedLowOffset, CoreExpectedHighOffset: return '1;
          default: return addr[7:0] >= CoreMaskOffset ? '1 : '0;
        endcase
      end
      case (addr)
        AddrWidth: return 32'h3;
        AddrIrqEn: return 32'h3FFF;
        AddrTimeoutScale: return 32'h3;
        default: return '0;
      endcase
    endfunction

    function bit writable(logic [12:0] addr);
      return stored_bits(addr) != '0;
    endfunction

    function logic core_error();
      foreach (core_err[c]) if (core_err[c] != '0) return 1'b1;
      return 1'b0;
    endfunction

    function logic [31:0] read(logic [12:0] addr);
      int unsigned core;
      int unsigned slot;
      if (!mapped(addr) || staging(addr)) return '0;
      if (timeout_count_register(addr, slot)) return {16'h0, timeout_count[slot]};
      if (in_core(addr, core)) begin
        case (addr[7:0])
          CoreStatusOffset: return {28'h0, core_err[core], 1'b0};
          CoreSettleOffset: return {28'h0, settle[core]};
          default: return core_words[core][addr[6:2]];
        endcase
      end
      case (addr)
        AddrId: return IdCode | IdVersion | 32'(num_cores);
        AddrWidth: return {30'h0, lanes};
        AddrErr: return {20'h0, layout_lost, 3'h0, core_error(), err};
        AddrIrqEn: return {18'h0, irq_en};
        AddrTimeoutScale: return {30'h0, timeout_scale};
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
    function bit error(bit write, logic [12:0] addr, logic [31:0] data);
      int unsigned slot;
      if (!mapped(addr)) return 1;
      if (write && timeout_count_register(addr, slot) && data[15:0] < TimeoutMinCount) return 1;
      return write && addr == AddrWidth && data[1:0] == 2'd3;
    endfunction

    function void write(logic [12:0] addr, logic [31:0] data);
      int unsigned core;
      int unsigned slot;
      if (error(1'b1, addr, data)) return;
      if (timeout_count_register(addr, slot)) begin
        timeout_count[slot] = data[15:0];
        return;
      end
      if (in_core(addr, core)) begin
        if (addr[7:0] == CoreStatusOffset) core_err[core] &= ~data[3:1];
        else if (addr[7:0] == CoreSettleOffset) settle[core] = data[3:0];
        else if (writable(addr)) core_words[core][addr[6:2]] = data & stored_bits(addr);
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
        AddrIrqEn: irq_en = data[13:0];
        AddrTimeoutScale: timeout_scale = data[1:0];
        default: ;
      endcase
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

    // With all_core_registers clear only CORE_STATUS and CORE_SETTLE of each
    // core are listed.
    function void mapped_addresses(ref logic [12:0] list[$], input bit all_core_registers = 1);
      list = {AddrId, AddrCtrl, AddrWidth, AddrErr, AddrIrqEn, AddrStaleCnt, AddrCrcCnt, AddrEpoch,
              AddrTimeoutScale, AddrDrainTimeout, AddrIsoTimeout, AddrResetTimeout, AddrOccTimeout};
      for (int unsigned c = 0; c < num_cores; c++) begin
        for (int unsigned offset = 0; offset < CoreMaskEnd; offset += 4) begin
          logic [12:0] addr;
          addr = core_addr(c, 8'(offset));
          if (!mapped(addr)) continue;
          if (all_core_registers || offset < CoreLbistOffset) list.push_back(addr);
        end
      end
    endfunction

    function void unmapped_addresses(ref logic [12:0] list[$]);
      list = {13'h001, 13'h002, 13'h007, 13'h022, 13'h034, 13'h0FC, 13'h120, 13'h3FC, 13'h402, 13'h450, 13'h45C,
              13'h480, 13'h4FC, 13'h550, 13'h1FFC, 13'h1FFF};
      list.push_back(core_addr(num_cores, CoreStatusOffset));
      list.push_back(core_addr(num_cores, CoreSettleOffset));
    endfunction

    // a value for a writable register that differs from its present and reset values
    function logic [31:0] fresh_value(logic [12:0] addr);
      logic [31:0] value;
      if (addr == AddrWidth) return read(addr) == 32'd0 ? 32'd1 : 32'd0;
      do begin
        value = $urandom & stored_bits(addr);
      end while (value == read(addr) || value == reset_value(addr) || error(1'b1, addr, value));
      return value;
    endfunction
  endclass

endpackage
