module cpn_owner_formal_tb;

  import cpn_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic stream_names;
  logic drained;
  logic lbist_start;
  logic lbist_busy;

  int unsigned accepts;
  int unsigned refusals;
  int unsigned ties;
  int unsigned stream_cycles;

  cpn_owner_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .stream_names_i(stream_names),
      .drained_i     (drained),
      .lbist_start_i (lbist_start),
      .lbist_busy_i  (lbist_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    stream_names = 1'b0;
    drained = 1'b1;
    lbist_start = 1'b0;
    lbist_busy = 1'b0;
    accepts = 0;
    refusals = 0;
    ties = 0;
    stream_cycles = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) begin
        accepts += u_harness.lbist_accept;
        refusals += u_harness.lbist_refused;
        ties += (u_harness.owner == OwnerIdle) && u_harness.stream_claim && lbist_start;
        stream_cycles += u_harness.stream_owns;
      end
      #1;
      // reset in mid-traffic, then a start and a claim in the first cycle after it
      if (cycle % 5000 == 4999) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        stream_names = 1'b1;
        lbist_start = 1'b1;
        continue;
      end
      stream_names = ($urandom_range(7) == 0) ? ~stream_names : stream_names;
      drained = ($urandom_range(3) != 0);
      lbist_start = ($urandom_range(5) == 0);
      lbist_busy = ($urandom_range(7) == 0) ? ~lbist_busy : lbist_busy;
    end

    if (accepts == 0 || refusals == 0 || ties == 0 || stream_cycles == 0) begin
      $display("TEST cpn_owner_formal FAIL too little traffic: %0d accepted, %0d refused, %0d ties",
               accepts, refusals, ties);
    end else begin
      $display("TEST cpn_owner_formal PASS %0d accepted, %0d refused, %0d ties", accepts, refusals, ties);
    end
    $finish;
  end

endmodule
