    // tap instructions and register lengths
    localparam bit [3:0] TapRegAccess = 4'b1000;
    localparam bit [3:0] TapRegStatus = 4'b1001;
    localparam int unsigned TapAccessBits = 46;
    localparam int unsigned TapStatusBits = 6;

    // tap status bits
    localparam int unsigned TapBusy = 0;
    localparam int unsigned TapError = 1;
    localparam int unsigned TapDropped = 2;
    localparam int unsigned TapIgnored = 3;

    realtime tap_launch_at;
    int unsigned tap_done_count;
    int unsigned tap_judged;
    int unsigned tap_outcomes[3];
    int unsigned apb_outcomes[3];

    // TMS and TDI change after the falling edge of TCK, TDO is read at the rising edge
    task tap_clock(bit tms, bit tdi, output bit tdo);
      @(negedge vif.tck);
      vif.tms = tms;
      vif.tdi = tdi;
      @(posedge vif.tck);
      tdo = vif.tdo;
    endtask

    task tap_moves(bit [7:0] tms, int unsigned count);
      bit tdo;
      for (int i = 0; i < count; i++) tap_clock(tms[i], 1'b0, tdo);
    endtask

    // the two edges in reset after trst_ni rises, then Run-Test/Idle
    task tap_leave_reset();
      tap_moves(8'b0000_0111, 4);
    endtask

    // from Run-Test/Idle to Run-Test/Idle
    task tap_ir(bit [3:0] code);
      bit tdo;
      tap_moves(8'b0000_0011, 4);
      for (int i = 0; i < 4; i++) tap_clock(i == 3, code[i], tdo);
      tap_moves(8'b0000_0001, 2);
    endtask

    // From Run-Test/Idle through Shift-DR. The scan ends in Run-Test/Idle, which launches
    // an access under REG_ACCESS, or waits in Pause-DR.
    task tap_dr(int unsigned length, bit [63:0] data_in, output bit [63:0] data_out,
                input bit to_pause = 1'b0);
      bit tdo;
      data_out = '0;
      tap_moves(8'b0000_0001, 3);
      for (int i = 0; i < length; i++) begin
        tap_clock(i == length - 1, data_in[i], tdo);
        data_out[i] = tdo;
      end
      if (to_pause) begin
        tap_clock(1'b0, 1'b0, tdo);
      end else begin
        tap_clock(1'b1, 1'b0, tdo);
        tap_clock(1'b0, 1'b0, tdo);
        tap_launch_at = $realtime;
      end
    endtask

    // from Pause-DR through Exit2-DR and Update-DR, launching at the edge that leaves it
    task tap_launch_from_pause();
      bit tdo;
      tap_clock(1'b1, 1'b0, tdo);
      tap_clock(1'b1, 1'b0, tdo);
      tap_clock(1'b0, 1'b0, tdo);
      tap_launch_at = $realtime;
    endtask

    function bit [63:0] tap_request(bit write, bit [RegAddrW-1:0] address, bit [31:0] data);
      return {18'd0, write, address, data};
    endfunction

    // REG_STATUS until BUSY reads 0, from Run-Test/Idle with REG_ACCESS loaded, and back
    task tap_wait_idle(output bit [5:0] status);
      bit [63:0] out;
      tap_ir(TapRegStatus);
      for (int poll = 0; poll < 40; poll++) begin
        tap_dr(TapStatusBits, '0, out);
        if (!out[TapBusy]) break;
      end
      status = out[5:0];
      if (status[TapBusy]) check_fail("TAP access still busy after 40 status scans");
      tap_ir(TapRegAccess);
    endtask

    // The result of the last launch, captured by a scan that launches a read of ID, which
    // must then be served.
    task tap_result(output bit [5:0] status, output bit [31:0] rdata);
      bit [63:0] out;
      bit [5:0] after;
      tap_wait_idle(after);
      tap_dr(TapAccessBits, tap_request(1'b0, RegId, 32'h0), out);
      status = out[37:32];
      rdata = out[31:0];
      if (!status[TapIgnored]) tap_done_count = (tap_done_count + 1) % 4;
      tap_wait_idle(after);
      tap_done_count = (tap_done_count + 1) % 4;
      if (after[TapError] || after[TapDropped] || after[TapIgnored] ||
          after[5:4] != tap_done_count) begin
        check_fail($sformatf("TAP read of ID after a judged access: status %b, DONE_COUNT %0d expected",
                             after, tap_done_count));
      end
    endtask

    // judges a read of ID launched at tap_launch_at
    task tap_judge(string what, access_outcome_e outcome, bit [5:0] status, bit [31:0] rdata,
                   int unsigned done_before);
      bit served;
      bit dropped;
      bit ignored;
      served = !status[TapError] && !status[TapDropped] && !status[TapIgnored] &&
               status[5:4] == (done_before + 1) % 4 && rdata == (32'hC0E5_0100 | num_cores);
      dropped = !status[TapError] && status[TapDropped] && !status[TapIgnored] &&
                status[5:4] == (done_before + 1) % 4 && rdata == 0;
      ignored = status[TapIgnored] && status[5:4] == done_before % 4;
      tap_judged++;
      tap_outcomes[outcome]++;
      case (outcome)
        AccessServed: begin
          if (!served) begin
            check_fail($sformatf("%s launched at %0t: expected served, seen status %b data %h (%s)",
                                 what, tap_launch_at, status, rdata,
                                 model.access.tap_window(tap_launch_at)));
          end
        end
        AccessError: begin
          if (!dropped && !ignored) begin
            check_fail($sformatf("%s launched at %0t: expected dropped or ignored, seen status %b data %h",
                                 what, tap_launch_at, status, rdata));
          end
        end
        default: begin
          if (!served && !dropped && !ignored) begin
            check_fail($sformatf("%s launched at %0t: status %b data %h is no outcome of the window",
                                 what, tap_launch_at, status, rdata));
          end
        end
      endcase
    endtask

    // an APB transfer whose setup phase starts now, so that the next pclk_i edge starts it
    task apb_access_now(input bit write, input bit [RegAddrW-1:0] address,
                        input bit [31:0] wdata, output bit [31:0] rdata, output bit error);
      int unsigned waits;
      apb_setup_at = $realtime;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = address;
      vif.pwdata = wdata;
      @(posedge vif.pclk);
      apb_start_at = $realtime;
      vif.penable <= 1'b1;
      waits = 0;
      do begin
        @(posedge vif.pclk);
        waits++;
      end while (!vif.pready && waits < 400);
      if (!vif.pready) check_fail($sformatf("APB access to %h never completed", address));
      apb_waits = waits;
      apb_done = vif.pready;
      apb_end_at = $realtime;
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    // One transfer in the first pclk_i cycle after a reset input rose, then transfers back to
    // back for about 100 clk_i cycles. Every one is judged by the model's window, a served
    // read must return the right data, and a write ended with PSLVERR must change nothing.
    task apb_first_cycle(string what);
      bit [31:0] data;
      bit [31:0] value;
      bit error;
      bit write;
      realtime stop_at;
      write = $urandom % 2;
      value = 32'(random_range(1, 255));
      if (write) apb_access_now(1'b1, RegIrqEn, value, data, error);
      else apb_access_now(1'b0, RegId, 32'h0, data, error);
      apb_outcomes[model.access.apb_outcome(apb_start_at)]++;
      $display("%s: first transfer %s at %0t, window %s, PSLVERR %0b after %0d access cycles, served from %0t",
               what, write ? "write" : "read", apb_start_at,
               model.access.apb_outcome(apb_start_at).name(), error, apb_waits,
               model.access.apb_served_from());
      apb_judge($sformatf("%s, first %s", what, write ? "write of IRQ_EN" : "read of ID"), error);
      if (write && !error) irq_enable_now = value;
      if (!write && !error && data != (32'hC0E5_0100 | num_cores)) begin
        check_fail($sformatf("%s: ID read %h in the first cycle", what, data));
      end
      stop_at = $realtime + 100 * 2.5;
      while ($realtime < stop_at) begin
        value = 32'(random_range(1, 255));
        apb_access(1'b1, RegIrqEn, value, data, error);
        apb_judge($sformatf("%s, write of IRQ_EN", what), error);
        if (!error) irq_enable_now = value;
        apb_access(1'b0, RegIrqEn, 32'h0, data, error);
        apb_judge($sformatf("%s, read of IRQ_EN", what), error);
        if (!error && data != irq_enable_now) begin
          check_fail($sformatf("%s: IRQ_EN reads %h, expected %h", what, data, irq_enable_now));
        end
      end
      require(!error, $sformatf("%s: no access served within 100 cycles", what));
    endtask

    // power-up from the state the simulator started in, with every reset low since time zero
    task power_up();
      int unsigned order;
      realtime rise_at;
      wait_cycles(random_range(3, 12));
      #(real'(random_range(100, 2400)) / 1000.0);
      order = $urandom % 3;
      if (order == 0) begin
        @(negedge vif.pclk);
        vif.presetn = 1'b1;
        wait_cycles(random_range(1, 8));
        #(real'(random_range(100, 2400)) / 1000.0);
      end
      vif.tile_ctl_rst_n = 1'b1;
      bus_reset_rise();
      reset_fall_at = 0;
      reset_enter_at = 0;
      rise_at = $realtime;
      if (order == 2) begin
        wait_cycles(random_range(1, 8));
        #(real'(random_range(100, 2400)) / 1000.0);
      end
      vif.presetn = 1'b1;
      vif.trst_n = 1'b1;
      $display("power-up: rst_ni rose at %0t, presetn_i at %0t", rise_at, $realtime);
    endtask

    // trst_ni low for a while, with the TAP idle or with an access in flight
    task tap_trst_pulse(bit in_flight);
      bit [63:0] out;
      int unsigned done_before;
      bit [5:0] status;
      bit [31:0] rdata;
      bit [31:0] value;
      realtime launched;
      if (in_flight) begin
        value = 32'(random_range(1, 255));
        tap_dr(TapAccessBits, tap_request(1'b1, RegIrqEn, value), out);
        repeat (random_range(0, 6)) @(posedge vif.tck);
      end
      #(real'(random_range(100, 19000)) / 1000.0);
      vif.trst_n = 1'b0;
      vif.tms = 1'b1;
      #(real'(random_range(1000, 60000)) / 1000.0);
      vif.trst_n = 1'b1;

      // the first launch that the scans allow
      tap_done_count = 0;
      tap_leave_reset();
      tap_ir(TapRegAccess);
      done_before = tap_done_count;
      tap_dr(TapAccessBits, tap_request(1'b0, RegId, 32'h0), out);
      launched = tap_launch_at;
      tap_result(status, rdata);
      tap_launch_at = launched;
      tap_judge(in_flight ? "TAP read right after trst_ni cut a write" : "TAP read right after trst_ni",
                in_flight ? AccessEither : AccessServed, status, rdata, done_before);
      if (status[TapDropped]) check_fail("TAP read right after trst_ni was dropped");
      if (in_flight) begin
        apb_read(RegIrqEn, rdata);
        if (rdata != irq_enable_now && rdata != value) begin
          check_fail($sformatf("IRQ_EN reads %h after trst_ni cut a TAP write of %h, was %h", rdata,
                               value, irq_enable_now));
        end
        irq_enable_now = rdata;
      end
    endtask

    // A read of ID waits in Pause-DR while rst_ni pulses, and is launched on the chosen TCK
    // edge after rst_ni rises (at or before the rise for an offset below one).
    task tap_across_bus_reset(int offset, int unsigned low_min = 4, int unsigned low_max = 40);
      bit [63:0] out;
      bit [5:0] status;
      bit [31:0] rdata;
      int unsigned done_before;
      realtime fall_delay;
      realtime low_time;
      realtime rise_at;
      realtime first_edge;
      realtime launch_edge;
      realtime last_edge;
      realtime launched;
      tap_dr(TapAccessBits, tap_request(1'b0, RegId, 32'h0), out, 1'b1);
      done_before = tap_done_count;
      @(posedge vif.clk);
      fall_delay = real'(random_range(100, 2400)) / 1000.0;
      low_time = 2.5 * random_range(low_min, low_max) + real'(random_range(100, 2400)) / 1000.0;
      rise_at = $realtime + fall_delay + low_time;
      last_edge = model.access.tck_edges[model.access.tck_edges.size()-1];
      first_edge = last_edge;
      while (first_edge <= rise_at) first_edge += model.access.tck_period;
      launch_edge = first_edge + model.access.tck_period * (offset - 1);
      while (launch_edge < $realtime + 5 * model.access.tck_period) begin
        launch_edge += model.access.tck_period;
      end
      fork
        begin
          #(fall_delay);
          bus_reset_fall();
          #(low_time);
          bus_reset_rise();
        end
        begin
          while ($realtime < launch_edge - 3.5 * model.access.tck_period) @(negedge vif.tck);
          tap_launch_from_pause();
          if (tap_launch_at != launch_edge) begin
            check_fail($sformatf("TAP launch at %0t, planned for %0t", tap_launch_at, launch_edge));
          end
        end
      join
      launched = tap_launch_at;
      tap_result(status, rdata);
      tap_launch_at = launched;
      tap_judge($sformatf("TAP read on TCK edge %0d after rst_ni rose", offset),
                model.access.tap_outcome(tap_launch_at), status, rdata, done_before);
    endtask

    // register access in the first cycle after power-up and after each reset
    task test_first_access();
      int unsigned kind;
      int unsigned rounds;
      int unsigned seen[6];
      bit [31:0] data;
      ready_percent = 90;
      tap_done_count = 0;
      tap_judged = 0;
      foreach (tap_outcomes[i]) tap_outcomes[i] = 0;
      foreach (apb_outcomes[i]) apb_outcomes[i] = 0;
      foreach (seen[i]) seen[i] = 0;
      irq_enable_now = '0;

      // power-up, an APB transfer at once and a TAP access after the scans that allow it
      power_up();
      fork
        apb_first_cycle("power-up");
        begin
          tap_leave_reset();
          tap_ir(TapRegAccess);
          tap_dr(TapAccessBits, tap_request(1'b0, RegId, 32'h0), data);
          begin
            bit [5:0] status;
            bit [31:0] rdata;
            realtime launched;
            access_outcome_e outcome;
            launched = tap_launch_at;
            outcome = model.access.tap_outcome(tap_launch_at);
            tap_result(status, rdata);
            tap_launch_at = launched;
            tap_judge("TAP read after power-up", outcome, status, rdata, 0);
          end
        end
      join

      // each reset alone in a random order, then an access in the first cycle after it
      rounds = 36;
      for (int round = 0; round < rounds; round++) begin
        kind = (round < 6) ? round : $urandom % 6;
        if (round >= rounds - 3) kind = 5;
        seen[kind]++;
        wait_cycles(random_range(2, 40));
        case (kind)
          0: begin
            bus_reset_pulse(random_range(3, 30));
            apb_first_cycle("bus reset");
          end
          1: begin
            @(posedge vif.clk);
            #(real'(random_range(100, 2400)) / 1000.0);
            vif.presetn = 1'b0;
            wait_cycles(random_range(4, 12));
            #(real'(random_range(100, 2400)) / 1000.0);
            vif.presetn = 1'b1;
            apb_first_cycle("APB reset");
          end
          2: begin
            tile_ctl_reset_pulse(random_range(4, 12));
            apb_first_cycle("tile-control reset");
          end
          3: tap_trst_pulse(1'b0);
          4: tap_trst_pulse(1'b1);
          default: begin
            // a reset of several TCK cycles puts the second edge after it in the drop window
            if (round == rounds - 3) tap_across_bus_reset(2, 40, 60);
            else if (round == rounds - 2) tap_across_bus_reset(7);
            else tap_across_bus_reset(int'(random_range(0, 8)) - 1);
          end
        endcase
      end
      $display("resets: %0d bus, %0d APB, %0d tile-control, %0d trst idle, %0d trst in flight, %0d bus with TAP",
               seen[0], seen[1], seen[2], seen[3], seen[4], seen[5]);
      $display("APB first transfers by window: %0d open, %0d error, %0d served",
               apb_outcomes[AccessEither], apb_outcomes[AccessError], apb_outcomes[AccessServed]);
      $display("TAP launches by window: %0d open, %0d dropped, %0d served", tap_outcomes[AccessEither],
               tap_outcomes[AccessError], tap_outcomes[AccessServed]);
      require(tap_outcomes[AccessError] > 0 && tap_outcomes[AccessServed] > 0,
              "TAP launches did not reach both the drop window and the served window");

      // a test checked bit for bit
      wait_cycles(600);
      resync_cores();
      apb_write(RegIrqEn, 32'h0);
      irq_enable_now = '0;
      send_sync();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 8);
      stop_all(4'd2);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    int unsigned waited_for_occ;

    task wait_occ_request(int unsigned core);
      waited_for_occ = 0;
      while (!vif.occ_req[core] && waited_for_occ < 40000) begin
        @(posedge vif.clk);
        waited_for_occ++;
      end
    endtask

    // Pulls the isolation acknowledge of a core low for 1 or 2 cycles, in the cycle or the
    // one after the OCC request of a capture rose. The OCC clock model needs at least 6
    // cycles of clk_i to answer, and the slice wants scan enable again only once the
    // synchronized answer is back, so scan allow has returned by then and the test goes on.
    task glitch_captures(int unsigned core, int unsigned captures, ref int unsigned glitches);
      for (int capture = 0; capture < captures; capture++) begin
        wait_occ_request(core);
        if (!vif.occ_req[core]) return;
        wait_cycles(random_range(0, 1));
        #(real'(random_range(100, 2400)) / 1000.0);
        iso_ack_drop[core] = 1'b1;
        wait_cycles(random_range(1, 2));
        #(real'(random_range(100, 2400)) / 1000.0);
        iso_ack_drop[core] = 1'b0;
        if (!vif.iso_req[core]) check_fail($sformatf("core %0d isolation request fell in a glitch", core));
        if (vif.occ_req[core] && !vif.occ_ack[core]) glitches++;
        while (vif.occ_req[core]) @(posedge vif.clk);
      end
    endtask

    // A glitch over the rise of the OCC acknowledge, lasting into the cycles in which the
    // slice wants scan enable again. The capture completes once, the request stays up until
    // its acknowledge, and the core's test ends with an error: the fail flag is set and the
    // tile sees no further shift until the layout turns the core off.
    task glitch_over_acknowledge(int unsigned core, output bit over_ack, output longint shifts);
      int unsigned captures;
      over_ack = 1'b0;
      wait_occ_request(core);
      if (!vif.occ_req[core]) return;
      captures = tile_captures[core];
      wait_cycles(2);
      #(real'(random_range(100, 2400)) / 1000.0);
      // the chains are not predicted from here, and the capture under way is taken as it comes
      model.core[core].blind = 1'b1;
      model.core[core].lenient_capture = 1'b1;
      iso_ack_drop[core] = 1'b1;
      for (int i = 0; i < 30; i++) begin
        @(posedge vif.clk);
        if (!vif.iso_req[core]) check_fail($sformatf("core %0d isolation request fell in a glitch", core));
        if (vif.occ_req[core] && vif.occ_ack[core]) over_ack = 1'b1;
      end
      #(real'(random_range(100, 2400)) / 1000.0);
      iso_ack_drop[core] = 1'b0;
      while (vif.occ_req[core] || vif.occ_ack[core]) @(posedge vif.clk);
      require(tile_captures[core] == captures + 1,
              $sformatf("core %0d made %0d captures under the long glitch, 1 expected", core,
                        tile_captures[core] - captures));
      shifts = tile_shifts[core];
    endtask

    // isolation acknowledge glitches inside capture windows of both cores
    task test_iso_ack_glitch();
      int unsigned glitches[MaxCores];
      int unsigned captures[MaxCores];
      bit over_ack;
      longint shifts_after;
      ready_percent = 85;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 24, 8);
      if (num_cores >= 2) layout_now.field[1].mode = ModeCompare;
      if (num_cores >= 2) layout_now.field[1].width = 48;
      if (num_cores >= 2) layout_now.field[1].offset = 40;
      layout_now.frame_words = (num_cores >= 2) ? 3 : 1;
      new_streams(layout_now, 10);
      for (int c = 0; c < num_cores; c++) begin
        glitches[c] = 0;
        captures[c] = tile_captures[c];
      end
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);
      fork
        begin
          glitch_captures(0, 6, glitches[0]);
          glitch_over_acknowledge(0, over_ack, shifts_after);
        end
        if (num_cores >= 2) glitch_captures(1, 9, glitches[1]);
      join
      wait_egress_idle(100000);
      require(tile_shifts[0] == shifts_after, "core 0 shifted after the test ended with an error");
      require(!vif.scan_en[0], "core 0 scan enable high after the test ended with an error");
      model.core[0].in_error = 1'b1;
      model.core[0].fail = 1'b1;
      stop_all(4'd2);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores && c < 2; c++) begin
        $display("core %0d: %0d short glitches inside capture windows, %0d captures",
                 c, glitches[c], tile_captures[c] - captures[c]);
        require(glitches[c] >= 5, $sformatf("core %0d: only %0d short glitches", c, glitches[c]));
        expect_restored(c);
      end
      expect_captures(0, 6);
      if (num_cores >= 2) expect_captures(1, 9);
      require(over_ack, "the long glitch did not cover the rise of the OCC acknowledge");
    endtask

    // longest run of cycles in which the ingress held a word back
    int unsigned stall_run;
    int unsigned stall_longest;
    bit stall_watch;

    task watch_ingress_stall();
      stall_run = 0;
      stall_longest = 0;
      while (stall_watch) begin
        @(posedge vif.clk);
        if (vif.in_valid && !vif.in_ready) stall_run++;
        else stall_run = 0;
        if (stall_run > stall_longest) stall_longest = stall_run;
      end
    endtask

    // Core 0 joins while its fabric never drains. Node 0 holds the applying DATA header for
    // the whole drain timeout with the words of core 1 queued behind it, while core 1 is in
    // the shift words of a pattern. The join is refused, core 0's field passes unchanged, every
    // bit of core 1 is checked, and a later join of core 0 is granted.
    task test_drain_timeout_queued();
      layout_t next;
      int unsigned last;
      int unsigned refused_at;
      last = num_cores - 1;
      ready_percent = 100;
      valid_percent = 100;
      tile_knobs[0].drain_never = 1'b1;
      start_link();
      layout_now = empty_layout(4'd1, 4);
      set_field(layout_now, last, ModeStream, 1'b1, 40, 64);
      new_streams(layout_now, 4);
      send_config(layout_now);
      // 33 frames of eight words end at shift word 16 of the fourth pattern
      send_data(layout_now, streams, 33, 6);

      // the next layout right behind the old one's packets, core 1 keeps its stream
      next = layout_now;
      next.epoch = 4'd2;
      set_field(next, 0, ModeStream, 1'b0, 4, 24);
      streams[0] = new(ModeStream, 1'b0);
      streams[0].add_patterns(2);
      model.refuse_join[0] = 1'b1;
      stall_watch = 1'b1;
      fork
        watch_ingress_stall();
      join_none
      send_config(next);
      send_data(next, streams, 40, 8);
      wait_egress_idle(60000);
      stall_watch = 1'b0;
      wait_cycles(100);
      $display("longest ingress stall %0d cycles while the header was held", stall_longest);
      require(stall_longest >= 3000,
              $sformatf("the applying header was not held behind the drain (longest stall %0d cycles)",
                        stall_longest));
      require(model.core[0].refused, "the join of core 0 was not refused");
      require(vif.drain_req[0] && !vif.iso_req[0], "drain request not held after the timeout");
      require(!vif.scan_en[0], "scan enable on the refused core");
      // a refused join releases the tile, and a drain that never came holds that release
      model.core[0].phase = PhaseRestore;
      check_registers("the refused join");
      model.core[0].phase = PhaseIdle;
      refused_at = payload_words_checked;

      // more traffic under the refusal, then the late acknowledge releases the tile
      send_data(next, streams, 20, 5);
      wait_egress_idle();
      require(payload_words_checked > refused_at, "no payload checked after the refusal");
      tile_knobs[0].drain_never = 1'b0;
      model.refuse_join[0] = 1'b0;
      wait_cycles(300);
      expect_restored(0);
      layout_now = next;
      layout_now.epoch = 4'd3;
      layout_now.field[0].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_egress_idle();
      apb_write(RegCoreBase + CoreStatus, 32'h3);
      model.core[0].refused = 1'b0;
      model.core[0].fail = 1'b0;

      // a granted join on the same tile
      next.epoch = 4'd4;
      streams[0] = new(ModeStream, 1'b0);
      streams[0].add_patterns(2);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 5);
      stop_all(4'd5);
      finish_model();
      check_registers();
      expect_captures(0, 1);
      expect_captures(last, 4);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask
