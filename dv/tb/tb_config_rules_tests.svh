    // ERR bits a test may clear: the sticky event bits 6:0, LAUNCH_REFUSED and LAYOUT_LOST
    localparam bit [31:0] RulesErrClear = 32'h7F | (32'h1 << ErrLaunchRefused) |
                                          (32'h1 << ErrLayoutLost);

    bit [3:0] rules_epoch;
    int unsigned rules_rejected;
    int unsigned rules_accepted;

    // the next stream epoch, 1 to 7, never the one just used
    function bit [3:0] rules_next_epoch();
      rules_epoch = (rules_epoch % 7) + 1;
      return rules_epoch;
    endfunction

    function bit [31:0] rules_record(int unsigned node, mode_e mode, int unsigned offset,
                                     int unsigned width);
      return config_record(node, '{mode: mode, reload: 1'b0, offset: offset, width: width});
    endfunction

    // Core 0 is in compare mode and the others in stream mode in every variant, so each
    // core keeps its pattern stream across the layouts.
    //   0: base, gaps of 8 bits
    //   1: no gaps
    //   2: last field up to the frame end
    //   3: last field up to the end of a 512-word frame
    //   4: widest fields
    //   5: narrowest fields
    function layout_t rules_layout(bit [3:0] epoch, int unsigned variant);
      layout_t layout;
      int unsigned last;
      int unsigned offset;
      int unsigned frame_bits;
      int unsigned compare_width;
      int unsigned stream_width;
      last = num_cores - 1;
      compare_width = (variant == 4) ? 240 : (variant == 5) ? 24 : 48;
      stream_width = (variant == 4) ? 64 : (variant == 5) ? 8 : 16;
      layout = empty_layout(epoch, 1);
      set_field(layout, 0, ModeCompare, 1'b0, 0, compare_width);
      offset = (variant == 1) ? compare_width : compare_width + 8;
      for (int c = 1; c < num_cores; c++) begin
        set_field(layout, c, ModeStream, 1'b0, offset, stream_width);
        offset += (variant == 1) ? stream_width : stream_width + 8;
      end
      frame_bits = layout.field[last].offset + layout.field[last].width;
      case (variant)
        1: layout.frame_words = (frame_bits + 31) / 32 + 1;
        2: begin
          layout.frame_words = (frame_bits + 31) / 32;
          layout.field[last].width = 32 * layout.frame_words - layout.field[last].offset;
        end
        3: begin
          layout.frame_words = MaxFrameWords;
          layout.field[last].offset = 32 * MaxFrameWords - 8;
          layout.field[last].width = 8;
        end
        default: layout.frame_words = (frame_bits + 31) / 32;
      endcase
      return layout;
    endfunction

    // ERR cleared in the DUT and, through model_write, in the model
    task rules_clear_errors();
      apb_write(RegErr, RulesErrClear);
    endtask

    // A CONFIG packet that breaks one rule. The model judges it, and a model that
    // accepts it fails the test rather than being followed.
    task rules_reject(string what, bit [31:0] words[$]);
      send_words(words);
      wait_egress_idle();
      wait_cycles(20);
      require(model.err[ErrCfgReject] && !model.pending.valid,
              $sformatf("%s: the model accepted a CONFIG that the spec rejects", what));
      check_registers(what);
      rules_clear_errors();
      rules_rejected++;
    endtask

    // a legal layout, applied with DATA and checked
    task rules_accept(string what, layout_t layout, int unsigned frames);
      layout_now = layout;
      send_config(layout_now);
      wait_egress_idle();
      require(!model.err[ErrCfgReject] && model.pending.valid &&
              model.pending.epoch == layout_now.epoch,
              $sformatf("%s: the model rejected a CONFIG that the spec accepts", what));
      send_data(layout_now, streams, frames, 2);
      wait_egress_idle();
      wait_cycles(20);
      require(model.active.valid && !model.active.retired && model.active.epoch == layout_now.epoch,
              $sformatf("%s: the layout was not applied in the model", what));
      check_registers(what);
      rules_accepted++;
    endtask

    // after a rejection the stream source starts over with a new epoch of the base layout
    task rules_resume(string what);
      rules_accept({what, ", then a new layout"}, rules_layout(rules_next_epoch(), 0), 3);
    endtask

    // layout records in node order
    task rules_reject_layout(string what, layout_t layout);
      bit [31:0] words[$];
      config_packet(words, layout, num_cores);
      rules_reject(what, words);
      rules_resume(what);
    endtask

    task rules_reject_records(string what, int unsigned frame_words, bit [31:0] records[$]);
      bit [31:0] words[$];
      pack_config(words, rules_next_epoch(), frame_words, records);
      rules_reject(what, words);
      rules_resume(what);
    endtask

    task test_config_rules();
      layout_t base;
      layout_t bad;
      bit [31:0] records[$];
      bit [31:0] words[$];
      bit [31:0] expected;
      int unsigned last;
      int unsigned frame_words;
      ready_percent = 85;
      valid_percent = 90;
      rules_epoch = 4'd0;
      rules_rejected = 0;
      rules_accepted = 0;
      last = num_cores - 1;
      start_link();

      // a good layout, with DATA through it
      base = rules_layout(rules_next_epoch(), 0);
      new_streams(base, 2);
      rules_accept("first layout", base, 6);

      // fields out of order or overlapping
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[1].offset = bad.field[0].offset + bad.field[0].width - 8;
      rules_reject_layout("second field overlaps the first by one shift word", bad);
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[0].offset = 24;
      bad.field[1].offset = 0;
      rules_reject_layout("second field wholly before the first", bad);

      // legal: fields back to back
      rules_accept("fields back to back", rules_layout(rules_next_epoch(), 1), 4);
      if (num_cores > 2) begin
        bad = rules_layout(rules_next_epoch(), 0);
        bad.field[last].offset = bad.field[last-1].offset + bad.field[last-1].width - 8;
        rules_reject_layout("last field overlaps the one before it", bad);
      end

      // fields past the frame end
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[last].width = 32 * bad.frame_words + 8 - bad.field[last].offset;
      rules_reject_layout("last field ends one shift word past the frame", bad);
      bad = empty_layout(rules_next_epoch(), 1);
      set_field(bad, 0, ModeCompare, 1'b0, 0, 48);
      rules_reject_layout("first and only field ends past the frame", bad);
      bad = rules_layout(rules_next_epoch(), 0);
      bad.frame_words = MaxFrameWords;
      bad.field[last].offset = 16383;
      bad.field[last].width = 8;
      rules_reject_layout("field at offset 16383 ends past the largest frame", bad);

      // a field ending at bit 16,384, then one at offset 0, which a 14-bit end would pass
      records.delete();
      records.push_back(rules_record(0, ModeCompare, 32 * MaxFrameWords - 48, 48));
      records.push_back(rules_record(1, ModeStream, 0, 16));
      rules_reject_records("second field at 0 after a field ending at bit 16,384",
                           MaxFrameWords, records);

      // legal: fields up to the frame end
      rules_accept("last field ends at the frame end", rules_layout(rules_next_epoch(), 2), 4);
      rules_accept("last field ends at the end of the largest frame",
                   rules_layout(rules_next_epoch(), 3), 2);

      // legal: the widest and the narrowest fields of each mode
      rules_accept("compare 240 and stream 64 bits", rules_layout(rules_next_epoch(), 4), 4);
      rules_accept("compare 24 and stream 8 bits", rules_layout(rules_next_epoch(), 5), 4);

      // field widths
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[last].width = 12;
      rules_reject_layout("stream field 12 bits wide", bad);
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[last].width = 72;
      bad.frame_words = (bad.field[last].offset + 72 + 31) / 32;
      rules_reject_layout("stream field 72 bits wide", bad);
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[last].width = 0;
      rules_reject_layout("stream field 0 bits wide", bad);
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[0].width = 32;
      rules_reject_layout("compare field 32 bits wide", bad);
      bad = rules_layout(rules_next_epoch(), 0);
      bad.field[0].width = 0;
      rules_reject_layout("compare field 0 bits wide", bad);

      // epoch bit 28 set on a CONFIG from the bus
      rules_reject_layout("bus CONFIG with epoch bit 28", rules_layout(4'h9, 0));

      // node numbers, record count and modes, from raw record lists
      base = rules_layout(4'd0, 0);
      frame_words = base.frame_words;
      layout_records(records, base, num_cores);
      records[1][31:27] = 5'd0;
      rules_reject_records("node 0 repeated", frame_words, records);

      layout_records(records, base, num_cores);
      records[0][31:27] = 5'd1;
      rules_reject_records("node 1 repeated", frame_words, records);

      layout_records(records, base, num_cores);
      records[0][31:27] = 5'd1;
      records[1][31:27] = 5'd0;
      rules_reject_records("nodes 1 then 0", frame_words, records);

      if (num_cores > 3) begin
        layout_records(records, base, num_cores);
        records[1][31:27] = 5'd2;
        records[2][31:27] = 5'd1;
        rules_reject_records("nodes 0, 2, 1 and 3", frame_words, records);
      end

      // NumCores + 1 records cannot all have ascending nodes below NumCores, so the
      // extra record also carries node NumCores
      layout_records(records, base, num_cores);
      records.push_back(rules_record(num_cores, ModeStream,
                                     base.field[last].offset + base.field[last].width, 8));
      rules_reject_records($sformatf("%0d records", num_cores + 1), frame_words + 1, records);

      layout_records(records, base, num_cores);
      records[last][26:25] = 2'd3;
      rules_reject_records("mode 3", frame_words, records);

      layout_records(records, base, num_cores);
      records[0][26:25] = 2'd0;
      rules_reject_records("mode 0", frame_words, records);

      layout_records(records, base, num_cores);
      records[last][31:27] = 5'(num_cores);
      rules_reject_records("node NumCores", frame_words, records);

      layout_records(records, base, num_cores);
      records[last][31:27] = 5'd31;
      rules_reject_records("node 31", frame_words, records);

      // Launched CONFIG with overlapping fields. Its loss belongs to the register source,
      // which holds no layout, and the stream layout stays active.
      bad = rules_layout(4'hC, 0);
      bad.field[1].offset = bad.field[0].offset + bad.field[0].width - 8;
      stage_layout(bad);
      wait_tx_idle();
      words.delete();
      launch_words(words, bad, 1'b0);
      launch_write(RegLaunch, LaunchStart, 1'b0);
      expected = model.launch(words);
      wait_launch_done("launched overlap");
      launch_expect(RegLaunchStatus, expected, 32'hF, "launched overlap: LAUNCH_STATUS");
      // LAUNCH_STATUS bit 3, REJECTED: inserted and refused by the content check
      require(expected == 32'h8,
              $sformatf("launched overlap: the model expects LAUNCH_STATUS %h, the spec REJECTED",
                        expected));
      wait_egress_idle();
      wait_cycles(20);
      require(model.err[ErrCfgReject] && !model.pending.valid && model.active.valid &&
              !model.active.retired,
              "launched overlap: the model accepted a CONFIG that the spec rejects");
      check_registers("launched overlap");
      rules_clear_errors();
      rules_rejected++;
      rules_resume("launched overlap");

      // a last good layout, used to the end
      layout_now = rules_layout(rules_next_epoch(), 2);
      rules_accept("last layout", layout_now, 6);
      stop_all(rules_next_epoch());
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 1);
        expect_restored(c);
      end
      $display("%s: %0d CONFIG packets rejected, %0d accepted, %0d applies", test_name,
               rules_rejected, rules_accepted, model.applies);
    endtask
