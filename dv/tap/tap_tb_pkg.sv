package tap_tb_pkg;

  // instructions
  localparam logic [3:0] InstrIdcode = 4'b0001;
  localparam logic [3:0] InstrRegAccess = 4'b1000;
  localparam logic [3:0] InstrRegStatus = 4'b1001;
  localparam logic [3:0] InstrBypass = 4'b1111;
  localparam logic [3:0] IrCapture = 4'b0001;

  localparam logic [31:0] TapIdcode = 32'h1C0E_5001;

  localparam int unsigned IrLength = 4;
  localparam int unsigned IdcodeLength = 32;
  localparam int unsigned AccessLength = 46;
  localparam int unsigned StatusLength = 6;
  localparam int unsigned BypassLength = 1;

  // access status bits
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusError = 1;
  localparam int unsigned StatusDropped = 2;
  localparam int unsigned StatusIgnored = 3;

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
  localparam int unsigned CoreLbistWords = 32;

  function automatic logic [12:0] core_addr(int unsigned core, logic [7:0] offset);
    return 13'(int'(CoreBase) + int'(CoreStride) * core + int'(offset));
  endfunction

  typedef enum logic [3:0] {
    TestLogicReset,
    RunTestIdle,
    SelectDrScan,
    CaptureDr,
    ShiftDr,
    Exit1Dr,
    PauseDr,
    Exit2Dr,
    UpdateDr,
    SelectIrScan,
    CaptureIr,
    ShiftIr,
    Exit1Ir,
    PauseIr,
    Exit2Ir,
    UpdateIr
  } tap_state_e;

  localparam int unsigned NumStates = 16;

  function automatic tap_state_e next_state(tap_state_e state, bit tms);
    case (state)
      TestLogicReset: return tms ? TestLogicReset : RunTestIdle;
      RunTestIdle: return tms ? SelectDrScan : RunTestIdle;
      SelectDrScan: return tms ? SelectIrScan : CaptureDr;
      CaptureDr: return tms ? Exit1Dr : ShiftDr;
      ShiftDr: return tms ? Exit1Dr : ShiftDr;
      Exit1Dr: return tms ? UpdateDr : PauseDr;
      PauseDr: return tms ? Exit2Dr : PauseDr;
      Exit2Dr: return tms ? UpdateDr : ShiftDr;
      UpdateDr: return tms ? SelectDrScan : RunTestIdle;
      SelectIrScan: return tms ? TestLogicReset : CaptureIr;
      CaptureIr: return tms ? Exit1Ir : ShiftIr;
      ShiftIr: return tms ? Exit1Ir : ShiftIr;
      Exit1Ir: return tms ? UpdateIr : PauseIr;
      PauseIr: return tms ? Exit2Ir : PauseIr;
      Exit2Ir: return tms ? UpdateIr : ShiftIr;
      default: return tms ? SelectDrScan : RunTestIdle;
    endcase
  endfunction

  // shortest tms sequence between two states
  function automatic void tms_path(tap_state_e from, tap_state_e to, ref bit path[$]);
    int distance[NumStates];
    int previous[NumStates];
    bit previous_tms[NumStates];
    int queue[$];
    path.delete();
    foreach (distance[s]) distance[s] = -1;
    distance[from] = 0;
    queue.push_back(int'(from));
    while (queue.size() != 0) begin
      int state;
      state = queue.pop_front();
      for (int tms = 0; tms < 2; tms++) begin
        tap_state_e target;
        target = next_state(tap_state_e'(state), bit'(tms));
        if (distance[target] < 0) begin
          distance[target] = distance[state] + 1;
          previous[target] = state;
          previous_tms[target] = bit'(tms);
          queue.push_back(int'(target));
        end
      end
    end
    for (int state = int'(to); state != int'(from); state = previous[state]) begin
      path.push_front(previous_tms[state]);
    end
  endfunction

  function automatic string state_name(int state);
    tap_state_e value;
    value = tap_state_e'(state);
    return value.name();
  endfunction

  function automatic int unsigned dr_length(logic [3:0] instruction);
    case (instruction)
      InstrIdcode: return IdcodeLength;
      InstrRegAccess: return AccessLength;
      InstrRegStatus: return StatusLength;
      default: return BypassLength;
    endcase
  endfunction

  // Reference of the controller, instruction and data registers. Bits whose
  // value comes from the bus side are marked unknown and are not compared.
  class tap_model;
    tap_state_e state;
    logic [3:0] instruction;
    logic [3:0] ir_shift;
    logic [63:0] dr_shift;
    logic [63:0] dr_known;
    int unsigned dr_bits;
    logic tdo;
    bit tdo_known;
    bit launched;

    function new();
      reset();
    endfunction

    function void reset();
      state = TestLogicReset;
      instruction = InstrIdcode;
      ir_shift = IrCapture;
      dr_shift = '0;
      dr_known = '0;
      dr_bits = 1;
      tdo = 1'b0;
      tdo_known = 1;
      launched = 0;
    endfunction

    function void capture_dr();
      dr_bits = dr_length(instruction);
      dr_known = '0;
      dr_shift = '0;
      case (instruction)
        InstrIdcode: begin
          dr_shift[31:0] = TapIdcode;
          dr_known[31:0] = '1;
        end
        InstrRegAccess: begin
          dr_known[45:38] = '1;
        end
        InstrRegStatus: ;
        default: dr_known[0] = 1'b1;
      endcase
    endfunction

    // rising edge of tck
    function void rise(bit tms, bit tdi);
      launched = 0;
      case (state)
        TestLogicReset: instruction = InstrIdcode;
        CaptureIr: ir_shift = IrCapture;
        ShiftIr: ir_shift = {tdi, ir_shift[3:1]};
        UpdateIr: instruction = ir_shift;
        CaptureDr: capture_dr();
        ShiftDr: begin
          dr_shift = dr_shift >> 1;
          dr_known = dr_known >> 1;
          dr_shift[dr_bits-1] = tdi;
          dr_known[dr_bits-1] = 1'b1;
        end
        UpdateDr: launched = instruction == InstrRegAccess;
        default: ;
      endcase
      state = next_state(state, tms);
      if (state == TestLogicReset) instruction = InstrIdcode;
    endfunction

    // falling edge of tck
    function void fall();
      tdo = 1'b0;
      tdo_known = 1;
      if (state == ShiftIr) begin
        tdo = ir_shift[0];
      end else if (state == ShiftDr) begin
        tdo = dr_shift[0];
        tdo_known = dr_known[0];
      end
    endfunction
  endclass

  // register file, as seen by either port
  class reg_model;
    int unsigned num_cores;
    logic [1:0] lanes;
    logic [11:0] irq_en;
    logic [3:0] settle[];
    logic [31:0] lbist[][CoreLbistWords];

    function new(int unsigned num_cores);
      this.num_cores = num_cores;
      settle = new[num_cores];
      lbist = new[num_cores];
      reset();
    endfunction

    function void reset();
      lanes = 2'd2;
      irq_en = '0;
      foreach (settle[c]) settle[c] = 4'd2;
      foreach (lbist[c, word]) lbist[c][word] = word >= CoreMaskOffset / 4 ? '1 : '0;
    endfunction

    function bit in_core(logic [12:0] addr, output int unsigned core);
      core = (int'(addr) - int'(CoreBase)) / int'(CoreStride);
      return addr >= CoreBase;
    endfunction

    function bit mapped(logic [12:0] addr);
      int unsigned core;
      if (addr[1:0] != 2'b00) return 0;
      if (in_core(addr, core)) begin
        return core < num_cores && (addr[7:0] < CoreHoleStart || (addr[7:0] >= CoreMaskOffset &&
                                                                   addr[7:0] < CoreMaskEnd));
      end
      return addr <= AddrEpoch;
    endfunction

    // bits that a write stores, zero for registers that hold nothing
    function logic [31:0] stored_bits(logic [12:0] addr);
      int unsigned core;
      if (!mapped(addr)) return '0;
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
        AddrIrqEn: return 32'hFFF;
        default: return '0;
      endcase
    endfunction

    function bit writable(logic [12:0] addr);
      return stored_bits(addr) != '0;
    endfunction

    function logic [31:0] read(logic [12:0] addr);
      int unsigned core;
      if (!mapped(addr)) return '0;
      if (in_core(addr, core)) begin
        if (addr[7:0] == CoreSettleOffset) return {28'h0, settle[core]};
        if (addr[7:0] >= CoreLbistOffset) return lbist[core][addr[7:2]];
        return '0;
      end
      case (addr)
        AddrId: return {16'hC0E5, 8'h01, 8'(num_cores)};
        AddrWidth: return {30'h0, lanes};
        AddrIrqEn: return {20'h0, irq_en};
        default: return '0;
      endcase
    endfunction

    function logic [31:0] reset_value(logic [12:0] addr);
      reg_model fresh;
      fresh = new(num_cores);
      return fresh.read(addr);
    endfunction

    // Every core stays idle, so no write is refused for ownership.
    function bit error(bit write, logic [12:0] addr, logic [31:0] data);
      if (!mapped(addr)) return 1;
      return write && addr == AddrWidth && data[1:0] == 2'd3;
    endfunction

    // The error and status bits stay clear because the stream is idle and no
    // LBIST run is started, so writes of ERR, CORE_STATUS, CTRL and the
    // control registers leave nothing to model.
    function void write(logic [12:0] addr, logic [31:0] data);
      int unsigned core;
      if (error(1'b1, addr, data) || !writable(addr)) return;
      data &= stored_bits(addr);
      if (in_core(addr, core)) begin
        if (addr[7:0] == CoreSettleOffset) settle[core] = data[3:0];
        else lbist[core][addr[7:2]] = data;
        return;
      end
      case (addr)
        AddrWidth: lanes = data[1:0];
        AddrIrqEn: irq_en = data[11:0];
        default: ;
      endcase
    endfunction

    function void mapped_addresses(ref logic [12:0] list[$]);
      list = {AddrId, AddrCtrl, AddrWidth, AddrErr, AddrIrqEn, AddrStaleCnt, AddrCrcCnt, AddrEpoch};
      for (int unsigned c = 0; c < num_cores; c++) begin
        for (int unsigned offset = 0; offset < CoreMaskEnd; offset += 4) begin
          if (mapped(core_addr(c, 8'(offset)))) list.push_back(core_addr(c, 8'(offset)));
        end
      end
    endfunction

    function void unmapped_addresses(ref logic [12:0] list[$]);
      list = {13'h001, 13'h002, 13'h007, 13'h020, 13'h024, 13'h120, 13'h3FC, 13'h402, 13'h450, 13'h45C,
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
      end while (value == read(addr) || value == reset_value(addr));
      return value;
    endfunction
  endclass

  // Runs a busy task of the testbench in a process of its own, for one caller
  // at a time. The caller claims the server before it writes the arguments, so
  // a second caller is refused instead of overwriting them.
  class request_server;
    string name;
    local bit claimed;
    local int unsigned requests;
    local int unsigned served;

    function new(string name);
      this.name = name;
      claimed = 0;
      requests = 0;
      served = 0;
    endfunction

    function bit claim();
      if (claimed) return 0;
      claimed = 1;
      return 1;
    endfunction

    // once the arguments are written
    task run();
      requests++;
      wait (served == requests);
    endtask

    // once the results are read
    function void leave();
      claimed = 0;
    endfunction

    // server side
    task next();
      wait (requests != served);
    endtask

    function void done();
      served = requests;
    endfunction
  endclass

endpackage
