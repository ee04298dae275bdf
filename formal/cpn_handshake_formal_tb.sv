module cpn_handshake_formal_tb;

  import cpn_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic                clk;
  logic                rst_n;
  logic                port_rst_n;
  logic                want;
  logic                allow;
  logic [TimeoutW-1:0] timeout_setting;
  logic                ack;

  int unsigned requests;
  int unsigned timeouts;
  int unsigned glitches;

  cpn_handshake_formal u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .port_rst_ni(port_rst_n),
      .want_i     (want),
      .allow_i    (allow),
      .timeout_i  (timeout_setting),
      .ack_i      (ack)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    port_rst_n = 1'b0;
    want = 1'b0;
    allow = 1'b1;
    timeout_setting = TimeoutW'(4);
    ack = 1'b0;
    requests = 0;
    timeouts = 0;
    glitches = 0;
    repeat (3) @(posedge clk);
    #1 port_rst_n = 1'b1;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (rst_n && port_rst_n) begin
        requests += !u_harness.req_q && u_harness.req;
        timeouts += u_harness.timeout;
        glitches += u_harness.req && u_harness.ack && !allow;
      end
      #1;
      // each reset alone in mid-traffic, then a request in the first cycle after
      // it, with timeouts below the synchronizer depth now and then
      if (cycle % 1000 == 999) begin
        if (cycle % 2000 == 1999) begin
          port_rst_n = 1'b0;
        end else begin
          rst_n = 1'b0;
          timeout_setting = TimeoutW'(cycle / 2000 % 3);
        end
        @(posedge clk);
        #1 rst_n = 1'b1;
        port_rst_n = 1'b1;
        want = 1'b1;
        continue;
      end
      want = ($urandom_range(7) == 0) ? ~want : want;
      // allow drops for a cycle or two at any time, raised requests included
      allow = allow ? ($urandom_range(7) != 0) : ($urandom_range(1) == 0);
      // a far side that mostly follows the request, sometimes late or wrong
      ack = ($urandom_range(9) == 0) ? ~ack : ($urandom_range(3) == 0 ? u_harness.req : ack);
      if (!u_harness.waiting) begin
        timeout_setting = TimeoutW'($urandom_range(12));
      end
    end

    if (requests == 0 || timeouts == 0 || glitches == 0) begin
      $display("TEST cpn_handshake_formal FAIL too little traffic: %0d requests, %0d timeouts, %0d allow drops under an acked request",
               requests, timeouts, glitches);
    end else begin
      $display("TEST cpn_handshake_formal PASS %0d requests, %0d timeouts, %0d allow drops under an acked request",
               requests, timeouts, glitches);
    end
    $finish;
  end

endmodule
