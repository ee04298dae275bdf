module sched_integ_flash
  import cpn_model_pkg::check_fail;
#(
  parameter int unsigned AxiDataW = 64,
  parameter int unsigned Words = 65536
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [31:0]         araddr_i,
  input  logic [7:0]          arlen_i,
  input  logic [2:0]          arsize_i,
  input  logic [1:0]          arburst_i,
  input  logic                arvalid_i,
  output logic                arready_o,
  output logic [AxiDataW-1:0] rdata_o,
  output logic [1:0]          rresp_o,
  output logic                rlast_o,
  output logic                rvalid_o,
  input  logic                rready_i
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned BeatWords = AxiDataW / 32;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned MaxOutstanding = 4;

  // knobs, set by the test
  int unsigned latency = 32;
  int unsigned ar_ready_percent = 100;
  int unsigned r_valid_percent = 100;
  bit [31:0] error_addr = 32'hFFFF_FFFF;
  bit [1:0] error_resp = 2'b10;

  // statistics
  longint unsigned cycle = 0;
  longint unsigned bursts_taken = 0;
  longint unsigned beats_sent = 0;
  longint unsigned rready_low = 0;
  int unsigned outstanding_max = 0;
  longint unsigned first_ar_cycle[bit [31:0]];

  logic [31:0] mem[Words];

  typedef struct {
    bit [31:0]   addr;
    int unsigned beats;
    longint      due;
  } burst_t;

  burst_t bursts[$];
  int unsigned beat;

  initial begin
    string path;
    foreach (mem[i]) mem[i] = '0;
    if ($value$plusargs("flash=%s", path)) $readmemh(path, mem);
    else check_fail("no flash image given (+flash=FILE)");
    void'($value$plusargs("flash_latency=%d", latency));
    void'($value$plusargs("flash_ar_ready=%d", ar_ready_percent));
    void'($value$plusargs("flash_r_valid=%d", r_valid_percent));
    if (latency < 1) latency = 1;
    beat = 0;
    arready_o = 1'b0;
    rvalid_o = 1'b0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
  end

  function automatic void check_burst(bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    if (burst != 2'b01) check_fail($sformatf("flash: burst type %0d at %h", burst, addr));
    if (size != $clog2(BeatBytes)) check_fail($sformatf("flash: size %0d at %h", size, addr));
    if (len > 15) check_fail($sformatf("flash: burst of %0d beats at %h", len + 1, addr));
    if (addr % BeatBytes != 0) check_fail($sformatf("flash: unaligned address %h", addr));
    if ((addr % 4096) + (len + 1) * BeatBytes > 4096) begin
      check_fail($sformatf("flash: burst of %0d beats at %h crosses 4 KB", len + 1, addr));
    end
    if (addr / 4 + (len + 1) * BeatWords > Words) check_fail($sformatf("flash: burst at %h past the end", addr));
  endfunction

  function automatic void drive_beat(burst_t head, int unsigned index);
    bit [31:0] word_addr;
    rresp_o <= 2'b00;
    for (int w = 0; w < BeatWords; w++) begin
      word_addr = head.addr + 32'((index * BeatWords + w) * 4);
      rdata_o[32*w+:32] <= mem[(word_addr / 4) % Words];
      if (word_addr == error_addr) rresp_o <= error_resp;
    end
    rlast_o <= (index == head.beats - 1);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      bursts.delete();
      beat = 0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
    end else begin
      if (arvalid_i && arready_o) begin
        burst_t entry;
        check_burst(araddr_i, arlen_i, arsize_i, arburst_i);
        entry.addr = araddr_i;
        entry.beats = arlen_i + 1;
        entry.due = longint'(cycle) + latency - 1;
        bursts.push_back(entry);
        bursts_taken++;
        if (!first_ar_cycle.exists(araddr_i)) first_ar_cycle[araddr_i] = cycle;
      end
      arready_o <= ($urandom % 100) < ar_ready_percent;
      if (rvalid_o && !rready_i) rready_low++;
      if (!rvalid_o || rready_i) begin
        if (rvalid_o) begin
          beats_sent++;
          beat++;
          if (rlast_o) begin
            void'(bursts.pop_front());
            beat = 0;
          end
        end
        if (bursts.size() > 0 && bursts[0].due <= longint'(cycle) &&
            ($urandom % 100) < r_valid_percent) begin
          drive_beat(bursts[0], beat);
          rvalid_o <= 1'b1;
        end else begin
          rvalid_o <= 1'b0;
          rlast_o <= 1'b0;
        end
      end

      // a burst counts from its address handshake to its last beat
      if (bursts.size() > outstanding_max) outstanding_max = bursts.size();
      if (bursts.size() > MaxOutstanding) begin
        check_fail($sformatf("flash: %0d bursts outstanding", bursts.size()));
      end
    end
  end

endmodule
