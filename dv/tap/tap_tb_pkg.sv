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
