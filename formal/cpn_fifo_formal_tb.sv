module cpn_fifo_formal_tb;

  localparam int unsigned Depth = 3;
  localparam int unsigned DataW = 2;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned CountW = $clog2(Depth + 1) + 1;

  logic              clk;
  logic              rst_n;
  logic [DataW-1:0]  in_data;
  logic              in_valid;
  logic              out_ready;
  logic [CountW-1:0] chosen_index;
  logic [DataW-1:0]  chosen_data;

  logic        stalled;
  int unsigned pushes;
  int unsigned pops;
  int unsigned chosen_pops;
  int unsigned full_cycles;

  cpn_fifo_formal #(
    .Depth(Depth),
    .DataW(DataW)
  ) u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .in_data_i     (in_data),
    .in_valid_i    (in_valid),
    .out_ready_i   (out_ready),
    .chosen_index_i(chosen_index),
    .chosen_data_i (chosen_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // random source and sink that keep the valid and ready rule
  task automatic drive();
    if (!stalled) begin
      in_valid = ($urandom_range(3) != 0);
      in_data = DataW'($urandom);
      if (u_harness.in_count_q == chosen_index) begin
        in_data = chosen_data;
      end
    end
    out_ready = ($urandom_range(3) != 0);
    stalled = in_valid && !u_harness.in_ready;
  endtask

  initial begin
    chosen_index = CountW'($urandom);
    chosen_data = DataW'($urandom);
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    stalled = 1'b0;
    pushes = 0;
    pops = 0;
    chosen_pops = 0;
    full_cycles = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) begin
        pushes += u_harness.push;
        pops += u_harness.pop;
        chosen_pops += u_harness.pop && (u_harness.out_count_q == chosen_index);
        full_cycles += !u_harness.in_ready;
      end
      #1;
      // reset in mid-traffic, then a transfer in the first cycle after it
      if (cycle % 5000 == 4999) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        in_valid = 1'b1;
        in_data = (chosen_index == '0) ? chosen_data : DataW'($urandom);
        out_ready = 1'b1;
        stalled = 1'b0;
        continue;
      end
      drive();
    end

    if (pushes < Cycles / 4 || pops < Cycles / 4 || chosen_pops == 0 || full_cycles == 0) begin
      $display("TEST cpn_fifo_formal FAIL too little traffic: %0d in, %0d out, %0d chosen, %0d full",
               pushes, pops, chosen_pops, full_cycles);
    end else begin
      $display("TEST cpn_fifo_formal PASS %0d in, %0d out, %0d chosen", pushes, pops, chosen_pops);
    end
    $finish;
  end

endmodule
