// AXI4 read slave over the flash function of the bench package. Bursts
// return in order, each first beat no earlier than the latency after its
// address was taken. The slave checks the master's side of the protocol.
module sched_dma_axi_slave
  import sched_dma_tb_pkg::*;
#(
  parameter int unsigned AxiDataW = 64,
  parameter int unsigned MaxBursts = 4
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // knobs
  input  logic [63:0]         salt_i,
  input  int unsigned         latency_i,
  input  int unsigned         ar_ready_pct_i,
  input  int unsigned         r_valid_pct_i,
  input  int unsigned         err_permille_i,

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
  input  logic                rready_i,

  output int unsigned         bursts_o,
  output int unsigned         errors_o,
  output string               first_error_o
);

  localparam int unsigned BeatBytes = AxiDataW / 8;

  typedef struct {
    logic [31:0]     addr;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  burst_t          queue[$];
  int unsigned     beat;
  longint unsigned cycle;
  int unsigned     max_seen;

  function automatic void fail(string text);
    errors_o++;
    if (first_error_o == "") first_error_o = text;
    $error("axi slave: %s", text);
  endfunction

  function automatic logic [AxiDataW-1:0] beat_data(logic [31:0] addr);
    logic [AxiDataW-1:0] data;
    for (int unsigned w = 0; w < AxiDataW / 32; w++) begin
      data[32*w+:32] = flash_word(salt_i, addr + 32'(4 * w));
    end
    return data;
  endfunction

  // a beat is offered from the burst at the head once it is due
  function automatic void offer();
    logic [31:0] addr;
    rvalid_o <= 1'b0;
    rlast_o <= 1'b0;
    rdata_o <= 'x;
    rresp_o <= 'x;
    if (queue.size() != 0 && queue[0].due <= cycle + 1 &&
        ($urandom_range(99) < r_valid_pct_i)) begin
      addr = queue[0].addr + 32'(beat * BeatBytes);
      rvalid_o <= 1'b1;
      rlast_o <= (beat + 1 == queue[0].beats);
      rdata_o <= beat_data(addr);
      rresp_o <= flash_resp(salt_i, addr, err_permille_i);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue.delete();
      beat = 0;
      cycle = 0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
      rdata_o <= '0;
      rresp_o <= '0;
    end else begin
      cycle++;

      // read data handshake
      if (rvalid_o && rready_i) begin
        if (beat + 1 == queue[0].beats) begin
          void'(queue.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end

      // address handshake and the master's rules
      if (arvalid_i && arready_o) begin
        burst_t one;
        if (arburst_i != 2'b01) fail($sformatf("arburst %0d is not INCR", arburst_i));
        if (arsize_i != 3'($clog2(BeatBytes))) fail($sformatf("arsize %0d", arsize_i));
        if (arlen_i > 8'd15) fail($sformatf("arlen %0d above 15", arlen_i));
        if (araddr_i % BeatBytes != 0) fail($sformatf("araddr %h not aligned", araddr_i));
        if ((araddr_i % 4096) + (32'(arlen_i) + 1) * BeatBytes > 4096) begin
          fail($sformatf("burst at %h of %0d beats crosses 4 KB", araddr_i, arlen_i + 1));
        end
        one.addr = araddr_i;
        one.beats = 32'(arlen_i) + 1;
        one.due = cycle + 64'(latency_i);
        queue.push_back(one);
        bursts_o++;
        if (queue.size() > MaxBursts) fail($sformatf("%0d bursts outstanding", queue.size()));
        if (queue.size() > max_seen) max_seen = queue.size();
      end

      // a beat must be taken in the cycle it is offered, because the master
      // reserves room before it issues
      if (rvalid_o && !rready_i) fail("rready low with a beat offered");

      arready_o <= ($urandom_range(99) < ar_ready_pct_i);
      offer();
    end
  end

  initial begin
    bursts_o = 0;
    errors_o = 0;
    first_error_o = "";
    max_seen = 0;
  end

endmodule
