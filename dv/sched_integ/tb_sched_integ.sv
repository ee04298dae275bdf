module tb_sched_integ
  import cpn_model_pkg::*;
  import cpn_tb_pkg::*;
  import sched_integ_pkg::*;
#(
  parameter int unsigned NumCores = 4,
  parameter int unsigned AxiDataW = 64
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime ClkHalf = 1.25;
  localparam realtime TckHalf = 10;
  localparam int unsigned Master = 0;
  localparam int unsigned Cpu = 1;
  localparam bit [15:0] NetEpochAddr = 16'h001C;

  logic clk;
  logic rst_n;
  logic tile_ctl_rst_n;
  logic tck;
  logic trst_n;
  logic tdo;
  logic start;

  // scheduler register port, driven by the safety CPU
  logic        sched_psel;
  logic        sched_penable;
  logic        sched_pwrite;
  logic [11:0] sched_paddr;
  logic [31:0] sched_pwdata;
  logic [31:0] sched_prdata;
  logic        sched_pready;
  logic        sched_pslverr;
  logic        sched_irq;
  logic        sched_busy;

  // flash
  logic [31:0]         araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arvalid;
  logic                arready;
  logic [AxiDataW-1:0] rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  // stream between the scheduler and the network
  logic [31:0] sched_out_data;
  logic        sched_out_valid;
  logic        sched_out_ready;
  logic [31:0] net_in_data;
  logic [31:0] net_out_data;
  logic        net_out_valid;
  logic        sched_in_ready;

  // network register port behind the arbiter: master 0 is the scheduler, 1 the CPU
  logic [1:0]       arb_psel;
  logic [1:0]       arb_penable;
  logic [1:0]       arb_pwrite;
  logic [1:0][15:0] arb_paddr;
  logic [1:0][31:0] arb_pwdata;
  logic [1:0][31:0] arb_prdata;
  logic [1:0]       arb_pready;
  logic [1:0]       arb_pslverr;
  logic             net_psel;
  logic             net_penable;
  logic             net_pwrite;
  logic [12:0]      net_paddr;
  logic [31:0]      net_pwdata;
  logic [31:0]      net_prdata;
  logic             net_pready;
  logic             net_pslverr;
  logic             net_irq;

  // tiles
  logic [NumCores-1:0][NumChains-1:0] scan_in;
  logic [NumCores-1:0][NumChains-1:0] scan_out;
  logic [NumCores-1:0] scan_en;
  logic [NumCores-1:0] shift;
  logic [NumCores-1:0] occ_req;
  logic [NumCores-1:0] occ_ack;
  logic [NumCores-1:0] drain_req;
  logic [NumCores-1:0] drain_ack;
  logic [NumCores-1:0] iso_req;
  logic [NumCores-1:0] iso_ack;
  logic [NumCores-1:0] tile_rst_req;
  logic [NumCores-1:0] tile_rst_ack;
  logic [NumCores-1:0][3:0] settle;
  logic [NumCores-1:0] tile_idle;
  logic tile_model_rst_n;

  // A tile at work runs its own tasks and reports busy on its idle input.
  bit tile_running[NumCores];
  bit drain_allowed[NumCores];
  bit check_loads[NumCores];
  bit single_test = 1'b0;
  int unsigned tests_started[NumCores];
  int unsigned capture_index[NumCores];
  int unsigned load_mismatches = 0;
  int unsigned loads_checked = 0;
  int unsigned captures_of_test[NumCores][$];
  bit [StateW-1:0] loads[16];

  // ingress fault, by word of the run
  bit inject_armed = 1'b0;
  int unsigned inject_at = 0;
  bit [31:0] inject_mask = '0;
  bit injected = 1'b0;
  int unsigned run_words = 0;

  string test_name;
  longint cycle = 0;
  longint cycle_limit;
  bit armed = 1'b0;
  flash_manifest manifest;
  semaphore net_lock;
  semaphore sched_lock;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #(TckHalf) tck = ~tck;
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_idle
    assign tile_idle[c] = !tile_running[c];
    assign settle[c] = 4'd2;
  end

  cpn_sched_top #(
    .NumTiles(NumCores),
    .AxiDataW(AxiDataW)
  ) u_sched (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (sched_psel),
    .penable_i  (sched_penable),
    .pwrite_i   (sched_pwrite),
    .paddr_i    (sched_paddr),
    .pwdata_i   (sched_pwdata),
    .prdata_o   (sched_prdata),
    .pready_o   (sched_pready),
    .pslverr_o  (sched_pslverr),
    .irq_o      (sched_irq),
    .busy_o     (sched_busy),
    .tile_idle_i(tile_idle),
    .araddr_o   (araddr),
    .arlen_o    (arlen),
    .arsize_o   (arsize),
    .arburst_o  (arburst),
    .arvalid_o  (arvalid),
    .arready_i  (arready),
    .rdata_i    (rdata),
    .rresp_i    (rresp),
    .rlast_i    (rlast),
    .rvalid_i   (rvalid),
    .rready_o   (rready),
    .out_data_o (sched_out_data),
    .out_valid_o(sched_out_valid),
    .out_ready_i(sched_out_ready),
    .in_data_i  (net_out_data),
    .in_valid_i (net_out_valid),
    .in_ready_o (sched_in_ready),
    .m_psel_o   (arb_psel[Master]),
    .m_penable_o(arb_penable[Master]),
    .m_pwrite_o (arb_pwrite[Master]),
    .m_paddr_o  (arb_paddr[Master]),
    .m_pwdata_o (arb_pwdata[Master]),
    .m_prdata_i (arb_prdata[Master]),
    .m_pready_i (arb_pready[Master]),
    .m_pslverr_i(arb_pslverr[Master])
  );

  sched_integ_flash #(
    .AxiDataW(AxiDataW)
  ) u_flash (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .araddr_i (araddr),
    .arlen_i  (arlen),
    .arsize_i (arsize),
    .arburst_i(arburst),
    .arvalid_i(arvalid),
    .arready_o(arready),
    .rdata_o  (rdata),
    .rresp_o  (rresp),
    .rlast_o  (rlast),
    .rvalid_o (rvalid),
    .rready_i (rready)
  );

  sched_integ_apb_arb u_arb (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (arb_psel),
    .penable_i  (arb_penable),
    .pwrite_i   (arb_pwrite),
    .paddr_i    (arb_paddr),
    .pwdata_i   (arb_pwdata),
    .prdata_o   (arb_prdata),
    .pready_o   (arb_pready),
    .pslverr_o  (arb_pslverr),
    .s_psel_o   (net_psel),
    .s_penable_o(net_penable),
    .s_pwrite_o (net_pwrite),
    .s_paddr_o  (net_paddr),
    .s_pwdata_o (net_pwdata),
    .s_prdata_i (net_prdata),
    .s_pready_i (net_pready),
    .s_pslverr_i(net_pslverr)
  );

  assign net_in_data = sched_out_data ^ ((inject_armed && run_words == inject_at) ? inject_mask : '0);

  // APB on the bus clock and reset
  cpn_top #(
    .NumCores(NumCores)
  ) u_net (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .tile_ctl_rst_ni(tile_ctl_rst_n),
    .in_data_i      (net_in_data),
    .in_valid_i     (sched_out_valid),
    .in_ready_o     (sched_out_ready),
    .out_data_o     (net_out_data),
    .out_valid_o    (net_out_valid),
    .out_ready_i    (sched_in_ready),
    .scan_in_o      (scan_in),
    .scan_out_i     (scan_out),
    .scan_en_o      (scan_en),
    .shift_o        (shift),
    .occ_req_o      (occ_req),
    .occ_ack_i      (occ_ack),
    .drain_req_o    (drain_req),
    .drain_ack_i    (drain_ack),
    .iso_req_o      (iso_req),
    .iso_ack_i      (iso_ack),
    .tile_rst_req_o (tile_rst_req),
    .tile_rst_ack_i (tile_rst_ack),
    .pclk_i         (clk),
    .presetn_i      (rst_n),
    .psel_i         (net_psel),
    .penable_i      (net_penable),
    .pwrite_i       (net_pwrite),
    .paddr_i        (net_paddr),
    .pwdata_i       (net_pwdata),
    .prdata_o       (net_prdata),
    .pready_o       (net_pready),
    .pslverr_o      (net_pslverr),
    .tck_i          (tck),
    .trst_ni        (trst_n),
    .tms_i          (1'b1),
    .tdi_i          (1'b0),
    .tdo_o          (tdo),
    .irq_o          (net_irq)
  );

  // The tile models and the port checks judge requests from their third reset edge on, but
  // the network drops its tile requests only four edges into the power-up reset, so from a
  // random start state they see the power-up reset four edges late.
  int unsigned power_up_edges = 0;

  always @(posedge clk) if (power_up_edges < 4) power_up_edges <= power_up_edges + 1;
  assign tile_model_rst_n = rst_n || (power_up_edges < 4);

  for (genvar c = 0; c < NumCores; c++) begin : g_tile
    tb_tile u_tile (
      .core_i        (c),
      .clk_i         (clk),
      .rst_ni        (tile_model_rst_n),
      .start_i       (start),
      .scan_in_i     (scan_in[c]),
      .scan_out_o    (scan_out[c]),
      .scan_en_i     (scan_en[c]),
      .shift_i       (shift[c]),
      .occ_req_i     (occ_req[c]),
      .occ_ack_o     (occ_ack[c]),
      .drain_req_i   (drain_req[c]),
      .drain_ack_o   (drain_ack[c]),
      .iso_req_i     (iso_req[c]),
      .iso_ack_o     (iso_ack[c]),
      .tile_rst_req_i(tile_rst_req[c]),
      .tile_rst_ack_o(tile_rst_ack[c])
    );
  end

  tb_checks #(
    .NumCores(NumCores)
  ) u_checks (
    .clk_i          (clk),
    .rst_ni         (tile_model_rst_n),
    .tile_ctl_rst_ni(tile_ctl_rst_n),
    .in_valid_i     (sched_out_valid),
    .in_ready_o     (sched_out_ready),
    .out_data_o     (net_out_data),
    .out_valid_o    (net_out_valid),
    .out_ready_i    (sched_in_ready),
    .scan_en_o      (scan_en),
    .shift_o        (shift),
    .occ_req_o      (occ_req),
    .occ_ack_i      (occ_ack),
    .drain_req_o    (drain_req),
    .drain_ack_i    (drain_ack),
    .iso_req_o      (iso_req),
    .iso_ack_i      (iso_ack),
    .tile_rst_req_o (tile_rst_req),
    .tile_rst_ack_i (tile_rst_ack),
    .settle_i       (settle),
    .pclk_i         (clk),
    .presetn_i      (rst_n),
    .psel_i         (net_psel),
    .penable_i      (net_penable),
    .pready_o       (net_pready),
    .pslverr_o      (net_pslverr)
  );

  // words of the current run on the link into the network
  bit busy_q = 1'b0;
  int unsigned since_reset = 0;

  always @(posedge clk) begin
    busy_q <= sched_busy;
    since_reset <= rst_n ? since_reset + 1 : 0;
    if (!rst_n || (sched_busy && !busy_q)) begin
      run_words <= 0;
    end else if (sched_out_valid && sched_out_ready) begin
      if (inject_armed && run_words == inject_at) begin
        injected <= 1'b1;
        inject_armed <= 1'b0;
      end
      run_words <= run_words + 1;
    end
  end

  // reset sequence of every run
  bit [31:0] epoch_read;
  bit [2:0] reset_epoch;
  bit epoch_seen = 1'b0;
  bit [31:0] reset_words[5];
  int unsigned runs_seen = 0;
  bit [15:0] run_number = '0;

  function automatic void check_reset_sequence();
    bit [31:0] config_words[$];
    bit [3:0] epoch;
    if (!epoch_seen) begin
      check_fail("run streamed before it read the network's EPOCH register");
      return;
    end
    epoch = {1'b0, reset_epoch};
    config_words = '{reset_words[1], reset_words[2]};
    if (reset_words[0] != SyncCode || reset_words[1][31:29] != 3'd1 || reset_words[1][28:25] != epoch ||
        reset_words[1][24:8] != 0 || reset_words[1][7:0] != header_check(reset_words[1]) ||
        reset_words[2] != {run_number, 16'h0000} || reset_words[3] != crc32_words(config_words) ||
        reset_words[4][31:29] != 3'd2 || reset_words[4][28:8] != {epoch, 17'd0} ||
        reset_words[4][7:0] != header_check(reset_words[4])) begin
      check_fail($sformatf("run %0d reset sequence %h %h %h %h %h, EPOCH read %h (epoch %0d and run number %0d expected)",
                           runs_seen, reset_words[0], reset_words[1], reset_words[2], reset_words[3],
                           reset_words[4], epoch_read, epoch, run_number));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) run_number = '0;
    if (rst_n && sched_busy && !busy_q) begin
      epoch_seen = 1'b0;
      runs_seen++;
      run_number = run_number == 16'hFFFF ? 16'd1 : run_number + 16'd1;
    end
    if (rst_n && arb_psel[Master] && arb_penable[Master] && arb_pready[Master] && !arb_pwrite[Master] &&
        !epoch_seen) begin
      if (arb_paddr[Master] != NetEpochAddr) begin
        check_fail($sformatf("first network access of a run at %h, not EPOCH", arb_paddr[Master]));
      end
      epoch_read = arb_prdata[Master];
      epoch_seen = 1'b1;
    end
    if (rst_n && sched_out_valid && sched_out_ready && run_words < 5) begin
      reset_words[run_words] = sched_out_data;
      if (run_words == 4) check_reset_sequence();
    end
  end

  // The outgoing stream of a run is framed from its headers. Every header carries a good check
  // code, every CONFIG takes the next epoch of the run's allocation, every DATA packet names
  // one of the two newest CONFIG epochs, and the packets that close the run are recorded.
  typedef enum int {
    FrameHeader,
    FrameConfig,
    FrameData
  } frame_state_e;

  frame_state_e frame_state = FrameHeader;
  int unsigned frame_left = 0;
  int unsigned frame_length = 0;
  int unsigned frames_left = 0;
  bit [2:0] allocated;
  bit allocated_any = 1'b0;
  bit run_config_seen = 1'b0;
  bit [3:0] config_epochs[2];
  string closing[$];

  function automatic bit [2:0] advance_epoch(bit [2:0] epoch);
    for (int i = 0; i < 2; i++) begin
      if ((epoch_read[4] && !epoch_read[3] && epoch == epoch_read[2:0]) ||
          (epoch_read[12] && !epoch_read[11] && epoch == epoch_read[10:8])) begin
        epoch = epoch + 3'd1;
      end
    end
    return epoch;
  endfunction

  function automatic void note_packet(string kind);
    closing.push_back(kind);
    if (closing.size() > 3) void'(closing.pop_front());
  endfunction

  function automatic void frame_word(bit [31:0] word);
    bit [2:0] expected;
    case (frame_state)
      FrameHeader: begin
        if (word == SyncCode) begin
          note_packet("sync");
          return;
        end
        if (word[7:0] != header_check(word)) begin
          check_fail($sformatf("run %0d sent header %h with a bad check code", runs_seen, word));
          return;
        end
        if (word[31:29] == 3'd1) begin
          expected = allocated_any ? advance_epoch(allocated + 3'd1) : advance_epoch(epoch_read[2:0] + 3'd1);
          if (word[28:25] != {1'b0, expected}) begin
            check_fail($sformatf("run %0d CONFIG %h with epoch %0d, allocation gives %0d", runs_seen, word,
                                 word[28:25], expected));
          end
          if (!run_config_seen) reset_epoch = expected;
          run_config_seen = 1'b1;
          allocated = word[27:25];
          allocated_any = 1'b1;
          config_epochs[1] = config_epochs[0];
          config_epochs[0] = word[28:25];
          note_packet(word[24:20] == 0 ? "config0" : "config");
          frame_left = word[24:20] + 2;
          frame_state = FrameConfig;
        end else if (word[31:29] == 3'd2) begin
          if (word[28:25] != config_epochs[0] && word[28:25] != config_epochs[1]) begin
            check_fail($sformatf("run %0d DATA %h names epoch %0d, the CONFIG epochs sent are %0d and %0d",
                                 runs_seen, word, word[28:25], config_epochs[0], config_epochs[1]));
          end
          note_packet(word[15:8] == 0 ? "data0" : "data");
          frame_length = word[24:16] + 2;
          frames_left = word[15:8];
          frame_left = frame_length;
          if (frames_left != 0) frame_state = FrameData;
        end else begin
          check_fail($sformatf("run %0d sent header %h of type %0d", runs_seen, word, word[31:29]));
        end
      end
      FrameConfig: begin
        frame_left--;
        if (frame_left == 0) frame_state = FrameHeader;
      end
      default: begin
        frame_left--;
        if (frame_left == 0) begin
          frames_left--;
          frame_left = frame_length;
          if (frames_left == 0) frame_state = FrameHeader;
        end
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && sched_busy && !busy_q) begin
      frame_state = FrameHeader;
      run_config_seen = 1'b0;
      config_epochs[0] = 4'hF;
      config_epochs[1] = 4'hF;
      closing.delete();
    end
    if (!rst_n) begin
      frame_state = FrameHeader;
      allocated_any = 1'b0;
    end
    if (rst_n && sched_out_valid && sched_out_ready && epoch_seen) frame_word(sched_out_data);
  end

  function automatic bit closed_by_reset_sequence();
    return closing.size() == 3 && closing[0] == "sync" && closing[1] == "config0" && closing[2] == "data0" &&
           frame_state == FrameHeader;
  endfunction

  // scheduler ports
  property p_stream_hold;
    @(posedge clk) disable iff (!armed || !rst_n)
      sched_out_valid && !sched_out_ready |=> sched_out_valid && $stable(sched_out_data);
  endproperty
  a_stream_hold : assert property (p_stream_hold)
  else check_fail("scheduler stream word changed or withdrawn before it was taken");

  always @(posedge clk) begin
    if (armed && rst_n && since_reset > 2 && !sched_in_ready) check_fail("scheduler in_ready_o low out of reset");
  end

  property p_apb_gap;
    @(posedge clk) disable iff (!armed || !rst_n)
      arb_psel[Master] && arb_pready[Master] |=> !arb_psel[Master];
  endproperty
  a_apb_gap : assert property (p_apb_gap)
  else check_fail("scheduler APB master started an access without a gap");

  // tiles at work and tests outside runs
  for (genvar c = 0; c < NumCores; c++) begin : g_watch
    bit drain_q = 1'b0;
    bit occ_q = 1'b0;

    always @(posedge clk) begin
      drain_q <= drain_req[c];
      occ_q <= occ_req[c];
      if (armed && rst_n) begin
        if (tile_running[c] && (scan_en[c] || shift[c] || occ_req[c] || iso_req[c] ||
                                tile_rst_req[c] || (drain_req[c] && !drain_allowed[c]))) begin
          check_fail($sformatf("running tile %0d sees scan_en %0b shift %0b occ %0b drain %0b iso %0b reset %0b",
                               c, scan_en[c], shift[c], occ_req[c], drain_req[c], iso_req[c],
                               tile_rst_req[c]));
        end
        if (drain_req[c] && !drain_q) begin
          if (!sched_busy) check_fail($sformatf("tile %0d drain requested outside a run", c));
          if (tests_started[c] > 0) captures_of_test[c].push_back(capture_index[c]);
          tests_started[c]++;
          capture_index[c] = 0;
        end
        if (occ_req[c] && !occ_q) begin
          if (check_loads[c]) check_load(c, g_tile[c].u_tile.state);
          capture_index[c]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (armed && single_test && $countones(drain_req) > 1) begin
      check_fail($sformatf("more than one tile in a test: drain requests %b", drain_req));
    end
  end

  function automatic void check_load(int unsigned c, bit [StateW-1:0] state);
    int unsigned index;
    int unsigned wrong;
    index = capture_index[c];
    if (index > manifest.patterns) begin
      check_fail($sformatf("tile %0d capture %0d, the image has %0d patterns", c, index,
                           manifest.patterns + 1));
      return;
    end
    loads_checked++;
    if (state == loads[index]) return;
    wrong = $countones(state ^ loads[index]);
    load_mismatches++;
    check_fail($sformatf("tile %0d capture %0d: %0d chain bits differ from the pattern tool's load", c,
                         index, wrong));
  endfunction

  // cycle watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle == cycle_limit) begin
      check_fail($sformatf("watchdog: test still running after %0d cycles", cycle));
      $display("TEST %s FAIL %s", test_name, first_error);
      $error("test %s failed", test_name);
      $finish;
    end
  end

  `include "tb_sched_integ_tests.svh"

  initial begin
    int unsigned limit;
    string path;
    rst_n = 1'b1;
    tile_ctl_rst_n = 1'b1;
    trst_n = 1'b1;
    start = 1'b0;
    sched_psel = 1'b0;
    sched_penable = 1'b0;
    sched_pwrite = 1'b0;
    sched_paddr = '0;
    sched_pwdata = '0;
    arb_psel[Cpu] = 1'b0;
    arb_penable[Cpu] = 1'b0;
    arb_pwrite[Cpu] = 1'b0;
    arb_paddr[Cpu] = '0;
    arb_pwdata[Cpu] = '0;
    for (int c = 0; c < NumCores; c++) begin
      tile_running[c] = 1'b0;
      drain_allowed[c] = 1'b0;
      check_loads[c] = 1'b0;
      tests_started[c] = 0;
      capture_index[c] = 0;
    end
    for (int c = 0; c < MaxCores; c++) begin
      tile_shifts[c] = 0;
      tile_captures[c] = 0;
      tile_resets[c] = 0;
      tile_isolations[c] = 0;
      iso_ack_drop[c] = 1'b0;
    end
    default_knobs();
    model = new(NumCores);
    net_lock = new(1);
    sched_lock = new(1);
    manifest = new();
    if (!$value$plusargs("manifest=%s", path)) check_fail("no manifest given (+manifest=FILE)");
    else void'(manifest.read(path));
    if (!$value$plusargs("loads=%s", path)) check_fail("no chain loads given (+loads=FILE)");
    else $readmemh(path, loads, 0, manifest.patterns);
    if (!$value$plusargs("test=%s", test_name)) test_name = "periodic";
    if (!$value$plusargs("cycles=%d", limit)) limit = 600000;
    cycle_limit = limit;

    // power-up: every reset together
    #0.2;
    rst_n = 1'b0;
    tile_ctl_rst_n = 1'b0;
    trst_n = 1'b0;
    start = 1'b1;
    run_test();
  end

  // The designs run on their start state until their reset synchronizers take the power-up
  // reset, so their assertions are off until then.
  initial begin
    $assertoff(0, u_net);
    $assertoff(0, u_sched);
    wait (rst_n === 1'b0);
    repeat (4) @(posedge clk);
    $asserton(0, u_net);
    $asserton(0, u_sched);
    armed = 1'b1;
  end

endmodule
