module tb_top
  import cpn_model_pkg::*;
  import cpn_tb_pkg::*;
  import tb_test_pkg::*;
#(
  parameter int unsigned NumCores = 2,
  parameter int unsigned TimeoutScale = 0,
  parameter int unsigned DrainTimeout = 4096,
  parameter int unsigned IsoTimeout = 1024,
  parameter int unsigned ResetTimeout = 1024,
  parameter int unsigned OccTimeout = 256
);

  timeunit 1ns;
  timeprecision 1ps;

  tb_if bus ();

  localparam realtime ClkHalf = 1.25;
  localparam realtime PclkHalf = 3.65;
  localparam realtime TckHalf = 10;

  // stream
  logic [31:0] in_data;
  logic in_valid;
  logic in_ready;
  logic [31:0] out_data;
  logic out_valid;
  logic out_ready;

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

  logic start;
  string test_name;
  longint cycle;
  longint cycle_limit;
  tb_test test;

  initial begin
    bus.clk = 1'b0;
    forever #(ClkHalf) bus.clk = ~bus.clk;
  end

  initial begin
    bus.pclk = 1'b0;
    #(real'($urandom % 7300) / 1000.0);
    forever #(PclkHalf) bus.pclk = ~bus.pclk;
  end

  initial begin
    bus.tck = 1'b0;
    forever #(TckHalf) bus.tck = ~bus.tck;
  end

  always_comb begin
    bus.scan_en = '0;
    bus.iso_req = '0;
    bus.iso_ack = '0;
    bus.drain_req = '0;
    bus.occ_req = '0;
    bus.occ_ack = '0;
    bus.drain_ack = '0;
    bus.tile_rst_req = '0;
    bus.shift = '0;
    bus.scan_en[NumCores-1:0] = scan_en;
    bus.iso_req[NumCores-1:0] = iso_req;
    bus.iso_ack[NumCores-1:0] = iso_ack;
    bus.drain_req[NumCores-1:0] = drain_req;
    bus.occ_req[NumCores-1:0] = occ_req;
    bus.occ_ack[NumCores-1:0] = occ_ack;
    bus.drain_ack[NumCores-1:0] = drain_ack;
    bus.tile_rst_req[NumCores-1:0] = tile_rst_req;
    bus.shift[NumCores-1:0] = shift;
  end

  assign bus.in_valid = in_valid;
  assign bus.in_ready = in_ready;
  assign bus.out_valid = out_valid;
  assign bus.out_ready = out_ready;

  cpn_top #(
    .NumCores    (NumCores),
    .TimeoutScale(TimeoutScale),
    .DrainTimeout(DrainTimeout),
    .IsoTimeout  (IsoTimeout),
    .ResetTimeout(ResetTimeout),
    .OccTimeout  (OccTimeout)
  ) u_dut (
    .clk_i          (bus.clk),
    .rst_ni         (bus.rst_n),
    .tile_ctl_rst_ni(bus.tile_ctl_rst_n),
    .in_data_i      (in_data),
    .in_valid_i     (in_valid),
    .in_ready_o     (in_ready),
    .out_data_o     (out_data),
    .out_valid_o    (out_valid),
    .out_ready_i    (out_ready),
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
    .pclk_i         (bus.pclk),
    .presetn_i      (bus.presetn),
    .psel_i         (bus.psel),
    .penable_i      (bus.penable),
    .pwrite_i       (bus.pwrite),
    .paddr_i        (bus.paddr),
    .pwdata_i       (bus.pwdata),
    .prdata_o       (bus.prdata),
    .pready_o       (bus.pready),
    .pslverr_o      (bus.pslverr),
    .tck_i          (bus.tck),
    .trst_ni        (bus.trst_n),
    .tms_i          (bus.tms),
    .tdi_i          (bus.tdi),
    .tdo_o          (bus.tdo),
    .irq_o          (bus.irq)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_tile
    tb_tile u_tile (
      .core_i        (c),
      .clk_i         (bus.clk),
      .rst_ni        (bus.rst_n),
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

  tb_fault #(
    .NumCores(NumCores)
  ) u_fault (
    .clk_i(bus.clk)
  );

  tb_checks #(
    .NumCores(NumCores)
  ) u_checks (
    .clk_i          (bus.clk),
    .rst_ni         (bus.rst_n),
    .tile_ctl_rst_ni(bus.tile_ctl_rst_n),
    .in_valid_i     (in_valid),
    .in_ready_o     (in_ready),
    .out_data_o     (out_data),
    .out_valid_o    (out_valid),
    .out_ready_i    (out_ready),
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
    .pclk_i         (bus.pclk),
    .presetn_i      (bus.presetn),
    .psel_i         (bus.psel),
    .penable_i      (bus.penable),
    .pready_o       (bus.pready),
    .pslverr_o      (bus.pslverr)
  );

  // tester driver
  transfer_t tx_current;

  always @(posedge bus.clk) begin
    // a word taken while the reset is on its way in is lost with the reset
    if (in_valid && in_ready && bus.rst_n) begin
      model.ingress_transfer(tx_current.lanes, tx_current.width);
      tx_holding = 1'b0;
    end
    if (!tx_holding && tx_queue.size() > 0) begin
      tx_current = tx_queue.pop_front();
      tx_holding = 1'b1;
    end
    if (tx_holding && tx_current.idle) begin
      in_valid <= 1'b0;
      in_data <= $urandom;
      bus.in_mark <= '0;
      tx_holding = 1'b0;
    end else if (tx_holding && ($urandom % 100) < valid_percent) begin
      in_valid <= 1'b1;
      in_data <= tx_current.lanes;
      bus.in_mark <= tx_current.mark;
    end else begin
      in_valid <= 1'b0;
      in_data <= $urandom;
      bus.in_mark <= '0;
    end
  end

  // egress monitor and scoreboard
  egress_entry rx_entry;
  bit [31:0] rx_assembly;
  int unsigned rx_bits;

  always @(posedge bus.clk) begin
    if (rx_flush) begin
      rx_entry = null;
      rx_flush = 1'b0;
    end
    // a transfer in reset is judged by the port assertions alone
    if (out_valid && out_ready && bus.rst_n) egress_transfer(out_data);
    out_ready <= ($urandom % 100) < ready_percent;
    rx_busy = (rx_entry != null);
  end

  function automatic void egress_transfer(bit [31:0] lanes);
    bit [31:0] expected;
    bit [31:0] lane_mask;
    segment_t segment;
    if (rx_entry == null) begin
      if (model.entries.size() == 0) begin
        check_fail($sformatf("egress word %0d (%h) that the model does not expect",
                             words_checked, lanes));
        return;
      end
      rx_entry = model.entries.pop_front();
      rx_assembly = '0;
      rx_bits = 0;
    end
    lane_mask = (rx_entry.width == 32) ? 32'hFFFF_FFFF : ((32'd1 << rx_entry.width) - 1);
    if ((lanes & ~lane_mask) != 0) begin
      check_fail($sformatf("egress lanes above width %0d not low: %h", rx_entry.width, lanes));
    end
    rx_assembly |= (lanes & lane_mask) << rx_bits;
    rx_bits += rx_entry.width;
    if (rx_bits < 32) return;
    expected = model.resolve(rx_entry);
    if (((rx_assembly ^ expected) & model.last_care) != 0) begin
      check_fail($sformatf("egress word %0d (%s): expected %h seen %h (diff %h)", words_checked,
                           rx_entry.what, expected, rx_assembly, expected ^ rx_assembly));
    end
    words_checked++;
    if (rx_entry.kind == EntryPayload) begin
      payload_words_checked++;
      if (keep_actual) begin
        foreach (rx_entry.segments[s]) begin
          segment = rx_entry.segments[s];
          while (actual_out[segment.core].size() < segment.stream_bit) begin
            actual_out[segment.core].push_back(1'b0);
          end
          for (int b = 0; b < segment.count; b++) begin
            actual_out[segment.core].push_back(rx_assembly[segment.word_bit+b]);
          end
        end
      end
    end
    if (rx_entry.kind == EntryFrameCrc) begin
      crc_words_checked++;
      if (rx_entry.crc_bad) inverted_crc_seen++;
    end
    rx_entry = null;
  endfunction

  // reset and clock edges for the model's windows of register access
  always @(bus.rst_n) if (model != null) model.access.rst_changed(bus.rst_n);
  always @(bus.presetn) if (model != null) model.access.presetn_changed(bus.presetn);
  always @(posedge bus.clk) if (model != null) model.access.clk_edge();
  always @(posedge bus.pclk) if (model != null) model.access.pclk_edge();
  always @(posedge bus.tck) if (model != null) model.access.tck_edge();

  // cycle watchdog
  always @(posedge bus.clk) begin
    cycle++;
    if (cycle == cycle_limit) begin
      check_fail($sformatf("watchdog: test still running after %0d cycles", cycle));
      $display("TEST %s FAIL %s", test_name, first_error);
      $error("test %s failed", test_name);
      $finish;
    end
  end

  // From a random start state the design runs on that state until its reset
  // synchronizers have taken the power-up reset, two or three clock edges
  // later, so its own assertions are off until then.
  initial begin
    $assertoff(0, u_dut);
    wait (bus.rst_n === 1'b0 && bus.tile_ctl_rst_n === 1'b0);
    repeat (4) @(posedge bus.clk);
    $asserton(0, u_dut);
  end

  initial begin
    int unsigned limit;
    bus.rst_n = 1'b1;
    bus.tile_ctl_rst_n = 1'b1;
    bus.presetn = 1'b1;
    bus.trst_n = 1'b1;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    bus.tms = 1'b1;
    bus.tdi = 1'b0;
    bus.in_mark = '0;
    start = 1'b0;
    cycle = 0;
    for (int c = 0; c < NumCores; c++) settle[c] = 4'd2;
    for (int c = 0; c < MaxCores; c++) begin
      tile_shifts[c] = 0;
      tile_captures[c] = 0;
      tile_resets[c] = 0;
      tile_isolations[c] = 0;
      iso_ack_drop[c] = 1'b0;
    end
    default_knobs();
    model = new(NumCores);
    model.timeout_parameters(TimeoutScale, '{16'(DrainTimeout), 16'(IsoTimeout), 16'(ResetTimeout),
                                           16'(OccTimeout)});
    model.access.clk_period = 2 * ClkHalf;
    model.access.pclk_period = 2 * PclkHalf;
    model.access.tck_period = 2 * TckHalf;

    // power-up reset asserts before the first clock edge
    #0.2;
    bus.rst_n = 1'b0;
    bus.tile_ctl_rst_n = 1'b0;
    bus.presetn = 1'b0;
    bus.trst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    cycle_limit = limit;
    start = 1'b1;
    test = new(bus, NumCores, test_name);
    test.run_test();
  end

endmodule
