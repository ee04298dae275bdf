module cpn_node_insert_formal_tb;

  import cpn_pkg::*;
  import cpn_node_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic                  clk;
  logic                  rst_n;
  queue_entry_t          entry;
  logic                  entry_valid;
  logic [ShiftWordW-1:0] resp;
  logic                  resp_valid;
  logic                  resp_compare;
  logic                  ready;
  logic                  pick;
  logic [4:0]            pick_bit;
  logic                  chosen_value;

  cpn_node_insert_formal u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .entry_i       (entry),
    .entry_valid_i (entry_valid),
    .resp_i        (resp),
    .resp_valid_i  (resp_valid),
    .resp_compare_i(resp_compare),
    .ready_i       (ready),
    .pick_i        (pick),
    .pick_bit_i    (pick_bit),
    .chosen_value_i(chosen_value)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // entries with fields of any legal shape, responses of either width, and
  // random stalls on every side
  logic entry_stalled;
  logic resp_stalled;

  task automatic drive();
    int unsigned lo;
    int unsigned hi;
    if (!entry_stalled) begin
      entry_valid = ($urandom_range(3) != 0);
      entry = '0;
      entry.beat.data = $urandom;
      entry.beat.tag.kind = beat_kind_e'($urandom_range(4));
      entry.beat.tag.sof = 1'($urandom);
      if ($urandom_range(2) != 0) begin
        lo = $urandom_range(31);
        hi = $urandom_range(31, lo);
        entry.lo = 5'(lo);
        entry.hi = 5'(hi);
        entry.count = BitCountW'(hi - lo + 1);
      end
    end
    if (!resp_stalled) begin
      resp_valid = ($urandom_range(2) != 0);
      resp = ShiftWordW'($urandom);
      resp_compare = 1'($urandom);
      pick = ($urandom_range(3) == 0) && (pick_bit < (resp_compare ? CompareWordBits : StreamWordBits));
      if (pick) begin
        resp[pick_bit] = chosen_value;
      end
    end
    ready = ($urandom_range(3) != 0);
    #0;
    entry_stalled = entry_valid && !u_harness.entry_ready;
    resp_stalled = resp_valid && !u_harness.resp_ready;
  endtask

  int unsigned picked_out;
  int unsigned field_beats;
  int unsigned full_store;

  initial begin
    pick_bit = 5'($urandom_range(23));
    chosen_value = 1'($urandom);
    rst_n = 1'b0;
    entry = '0;
    entry_valid = 1'b0;
    resp = '0;
    resp_valid = 1'b0;
    resp_compare = 1'b0;
    ready = 1'b0;
    pick = 1'b0;
    entry_stalled = 1'b0;
    resp_stalled = 1'b0;
    picked_out = 0;
    field_beats = 0;
    full_store = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive();

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) begin
        picked_out += u_harness.picked_leaves;
        field_beats += u_harness.leave && (u_harness.last_q.count != '0);
        full_store += !u_harness.resp_ready;
      end
      #1;
      if (cycle % 10000 == 9999) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        entry_stalled = 1'b0;
        resp_stalled = 1'b0;
      end
      drive();
    end

    if (picked_out < 100 || field_beats < 1000 || full_store == 0) begin
      $display("TEST cpn_node_insert_formal FAIL too little traffic: %0d picked bits out, %0d field beats, %0d full cycles",
               picked_out, field_beats, full_store);
    end else begin
      $display("TEST cpn_node_insert_formal PASS %0d picked bits out, %0d field beats, %0d full cycles",
               picked_out, field_beats, full_store);
    end
    $finish;
  end

endmodule
