  // flash read port model

  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    longint unsigned ready_at;
  } burst_t;

  int unsigned axi_latency = 4;
  int unsigned arready_percent = 70;
  int unsigned rvalid_percent = 80;
  burst_t bursts[$];
  int unsigned beat_index = 0;
  int unsigned most_outstanding = 0;

  function automatic logic [AxiDataW-1:0] beat_data(logic [31:0] addr);
    logic [AxiDataW-1:0] value;
    for (int k = 0; k < BeatBytes / 4; k++) value[32*k+:32] = flash.word(addr + 4 * k);
    return value;
  endfunction

  // outputs, driven by the bench module at the clock edge
  logic arready_q = 1'b0;
  logic rvalid_q = 1'b0;
  logic rlast_q = 1'b0;
  logic [1:0] rresp_q = '0;
  logic [AxiDataW-1:0] rdata_q = '0;

  function void flash_edge();
    burst_t burst;
    logic [31:0] addr;
    if (!vif.rst_n) begin
      arready_q = 1'b0;
      rvalid_q = 1'b0;
      rlast_q = 1'b0;
      rresp_q = '0;
      rdata_q = '0;
      bursts.delete();
      beat_index = 0;
    end else if (active) begin
      // address channel
      if (vif.arvalid && vif.arready) begin
        checks++;
        if (vif.araddr % BeatBytes != 0) mismatch($sformatf("flash: araddr %08h not aligned to the beat", vif.araddr));
        if (vif.arlen > 8'd15) mismatch($sformatf("flash: arlen %0d above 15", vif.arlen));
        if (vif.arsize != 3'($clog2(BeatBytes))) mismatch($sformatf("flash: arsize %0d", vif.arsize));
        if (vif.arburst != AxiBurstIncr) mismatch($sformatf("flash: arburst %0d", vif.arburst));
        if ((vif.araddr % PageBytes) + (vif.arlen + 1) * BeatBytes > PageBytes)
          mismatch($sformatf("flash: burst at %08h of %0d beats crosses 4 KB", vif.araddr, vif.arlen + 1));
        if (bursts.size() >= MaxOutstanding) mismatch("flash: a fifth burst issued while four are outstanding");
        if (!vif.busy) mismatch("flash: burst issued while no run is in progress");
        burst.addr = vif.araddr;
        burst.beats = vif.arlen + 1;
        burst.ready_at = cycle + axi_latency;
        bursts.push_back(burst);
        if (bursts.size() > most_outstanding) most_outstanding = bursts.size();
        if (bursts.size() == MaxOutstanding) cover_hit("axi_four_outstanding");
        if ((vif.araddr % PageBytes) + (vif.arlen + 1) * BeatBytes == PageBytes) cover_hit("axi_burst_to_page_end");
        if (vif.arlen == 8'd15) cover_hit("axi_sixteen_beats");
        note_fetch(vif.araddr);
      end

      // data channel
      if (vif.rvalid && !vif.rready) mismatch("flash: rready low while a beat is valid");
      if (vif.rvalid && vif.rready) begin
        if (vif.rresp != AxiRespOkay) cover_hit("axi_error_beat");
        if (vif.rlast) begin
          void'(bursts.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end

      arready_q = rng_axi.percent(arready_percent);
      if (!vif.rvalid || vif.rready) begin
        if (bursts.size() > 0 && cycle >= bursts[0].ready_at && rng_axi.percent(rvalid_percent)) begin
          addr = bursts[0].addr + beat_index * BeatBytes;
          rvalid_q = 1'b1;
          rdata_q = beat_data(addr);
          rresp_q = flash.resp(addr);
          rlast_q = beat_index == bursts[0].beats - 1;
        end else begin
          rvalid_q = 1'b0;
          rlast_q = 1'b0;
        end
      end
    end
  endfunction

