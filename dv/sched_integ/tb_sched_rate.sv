module tb_sched_rate
  import cpn_model_pkg::check_fail;
  import cpn_model_pkg::error_count;
  import cpn_model_pkg::first_error;
  import sched_integ_pkg::*;
#(
  parameter int unsigned NumCores = 4,
  parameter int unsigned AxiDataW = 32,
  parameter int unsigned Latency = 32
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam real Target = 95.0;

  logic clk;
  logic rst_n;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        busy;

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

  logic [31:0] out_data;
  logic        out_valid;
  logic [31:0] loop_data;
  logic        loop_valid;
  logic        in_ready;

  logic        m_psel;
  logic        m_penable;
  logic        m_pwrite;
  logic [15:0] m_paddr;
  logic [31:0] m_pwdata;
  logic        m_pready;

  flash_manifest manifest;
  longint cycle = 0;
  longint words_out = 0;
  longint first_word_cycle = -1;
  longint last_word_cycle = -1;
  string test_name = "stream_rate";

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  cpn_sched_top #(
    .NumTiles(NumCores),
    .AxiDataW(AxiDataW)
  ) u_sched (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (psel),
    .penable_i  (penable),
    .pwrite_i   (pwrite),
    .paddr_i    (paddr),
    .pwdata_i   (pwdata),
    .prdata_o   (prdata),
    .pready_o   (pready),
    .pslverr_o  (pslverr),
    .irq_o      (irq),
    .busy_o     (busy),
    .tile_idle_i('1),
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
    .out_data_o (out_data),
    .out_valid_o(out_valid),
    .out_ready_i(1'b1),
    .in_data_i  (loop_data),
    .in_valid_i (loop_valid),
    .in_ready_o (in_ready),
    .m_psel_o   (m_psel),
    .m_penable_o(m_penable),
    .m_pwrite_o (m_pwrite),
    .m_paddr_o  (m_paddr),
    .m_pwdata_o (m_pwdata),
    .m_prdata_i ('0),
    .m_pready_i (m_pready),
    .m_pslverr_i(1'b0)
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

  // Network stand-in. Every register reads zero without a wait state, and the sink returns
  // each word a cycle later, so the run's return checks pass.
  assign m_pready = m_psel && m_penable;

  always @(posedge clk) begin
    loop_valid <= rst_n && out_valid;
    loop_data <= out_data;
  end

  // image words after the reset sequence
  int unsigned run_words = 0;
  bit busy_q = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    busy_q <= busy;
    if (busy && !busy_q) run_words = 0;
    if (rst_n && out_valid) begin
      if (run_words >= 5 && run_words < 5 + manifest.image_words["rate"]) begin
        if (first_word_cycle < 0) first_word_cycle = cycle;
        last_word_cycle = cycle;
        words_out++;
      end
      run_words++;
    end
    if (rst_n && !in_ready && busy) check_fail("in_ready_o low during the run");
  end

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata, output bit [31:0] rdata);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    if (pslverr) check_fail($sformatf("register access %h answered with an error", addr));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    string path;
    bit [31:0] data;
    longint image_ar;
    longint span;
    longint span_latency;
    real share;
    real share_latency;
    manifest = new();
    if (!$value$plusargs("manifest=%s", path)) check_fail("no manifest given (+manifest=FILE)");
    else void'(manifest.read(path));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    rst_n = 1'b1;
    loop_valid = 1'b0;
    loop_data = '0;
    u_flash.latency = Latency;
    #0.2;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    apb(1'b1, cpn_sched_pkg::RegTileBase, manifest.prog["rate"], data);
    apb(1'b1, cpn_sched_pkg::RegRunNow, 32'h1, data);
    do begin
      repeat (100) @(posedge clk);
      apb(1'b0, cpn_sched_pkg::RegRunCount, '0, data);
    end while (data[15:0] == 0 && cycle < 200000);
    apb(1'b0, cpn_sched_pkg::RegTileBase + 12'hC, '0, data);
    if (data[7:0] != 8'h01) check_fail($sformatf("RESULT(0) %h, the run did not pass", data));

    image_ar = u_flash.first_ar_cycle.exists(manifest.image_addr["rate"]) ?
        longint'(u_flash.first_ar_cycle[manifest.image_addr["rate"]]) : -1;
    if (words_out != manifest.image_words["rate"] || image_ar < 0) begin
      check_fail($sformatf("%0d image words seen on the stream, %0d expected", words_out,
                           manifest.image_words["rate"]));
    end else begin
      span = last_word_cycle - first_word_cycle + 1;
      span_latency = last_word_cycle - image_ar + 1;
      share = 100.0 * real'(words_out) / real'(span);
      share_latency = 100.0 * real'(words_out) / real'(span_latency);
      $display("stream_rate: %0d words, %0d cycles from the first image word (%.2f %%), %0d cycles from the image's first read address (%.2f %%), target %.0f %%",
               words_out, span, share, span_latency, share_latency, Target);
      $display("stream_rate: %0d bursts, at most %0d outstanding, %0d cycles with RVALID and RREADY low, %0d cycle latency, %0d-bit data",
               u_flash.bursts_taken, u_flash.outstanding_max, u_flash.rready_low, Latency, AxiDataW);
      if (share_latency < Target) check_fail($sformatf("stream share %.2f %% below %.0f %%", share_latency, Target));
      if (u_flash.rready_low != 0) check_fail("RREADY fell while read data was waiting");
    end
    if (error_count == 0) $display("TEST %s PASS", test_name);
    else begin
      $display("TEST %s FAIL %s", test_name, first_error);
      $error("test %s failed", test_name);
    end
    $finish;
  end

endmodule
