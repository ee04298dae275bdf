  // network stand-in: register answers and the returned stream

  typedef struct {
    logic [31:0] word;
    longint unsigned due;
  } return_word_t;

  int unsigned net_waits = 0;
  int unsigned net_waited = 0;
  bit net_in_access = 1'b0;
  apb_answer_e net_answer;
  logic [31:0] net_rdata;
  int unsigned net_slow[int unsigned];

  return_word_t return_queue[$];
  logic [31:0] rx_words[$];
  int unsigned rx_need = 0;
  int unsigned rx_packet = 0;

  // outputs, driven by the bench module at the clock edge
  logic m_pready_q = 1'b0;
  logic m_pslverr_q = 1'b0;
  logic [31:0] m_prdata_q = '0;
  logic in_valid_q = 1'b0;
  logic [31:0] in_data_q = '0;
  logic out_ready_q = 1'b0;

  // register port of the network
  function void standin_apb_edge();
    if (!vif.rst_n) begin
      m_pready_q = 1'b0;
      m_pslverr_q = 1'b0;
      m_prdata_q = '0;
      net_in_access = 1'b0;
    end else if (active) begin
      m_pready_q = 1'b0;
      m_pslverr_q = 1'b0;
      m_prdata_q = '0;
      if (vif.m_psel && !vif.m_penable) begin
        net_answer = net.access(vif.m_pwrite, vif.m_paddr, vif.m_pwdata, net_rdata);
        net_waits = net_slow.exists(vif.m_paddr) ? net_slow[vif.m_paddr] : rng_net.below(net.wait_max + 1);
        net_waited = 0;
        net_in_access = 1'b1;
      end else if (vif.m_psel && vif.m_penable && net_in_access) begin
        net_waited++;
      end else if (!vif.m_psel) begin
        net_in_access = 1'b0;
      end
      if (net_in_access && net_answer != ApbHang && net_waited >= net_waits) begin
        m_pready_q = 1'b1;
        m_pslverr_q = net_answer == ApbSlvErr;
        m_prdata_q = net_answer == ApbOkay && !vif.m_pwrite ? net_rdata : '0;
        net_in_access = 1'b0;
      end
    end
  endfunction

  // egress of a frame: payload replaced by response bits, crc recomputed and inverted where the ingress check failed
  function automatic void egress_packet(ref logic [31:0] words[$]);
    int unsigned frame_words;
    int unsigned frames;
    int unsigned at;
    logic [31:0] state_in;
    logic [31:0] state_out;
    logic [63:0] noise;
    if (words[0][31:29] != TypeData) return;
    frame_words = int'(words[0][24:16]) + 1;
    frames = words[0][15:8];
    at = 1;
    for (int unsigned f = 0; f < frames; f++) begin
      state_in = 32'hFFFF_FFFF;
      state_out = 32'hFFFF_FFFF;
      for (int unsigned w = 0; w < frame_words; w++) begin
        state_in = crc32::step(state_in, words[at]);
        noise = rng_net.next();
        if (net.scramble) words[at] = words[at] ^ noise[31:0];
        state_out = crc32::step(state_out, words[at]);
        at++;
      end
      words[at] = words[at] == ~state_in ? ~state_out : state_out;
      at++;
    end
  endfunction

  function automatic void packet_received();
    ret_fault_e fault;
    return_word_t entry;
    int unsigned frame_words;
    fault = net.faults.exists(rx_packet) ? net.faults[rx_packet] : RetPass;
    if (fault != RetPass) cover_hit($sformatf("return_fault_%s", fault.name()));
    egress_packet(rx_words);
    case (fault)
      RetDrop: rx_words.delete();
      RetHeader: rx_words[0] = rx_words[0] ^ 32'h0000_0001;
      RetCrc: begin
        if (rx_words[0][31:29] == TypeConfig) begin
          rx_words[rx_words.size()-1] = rx_words[rx_words.size()-1] ^ 32'h0000_0001;
        end else if (rx_words[0][31:29] == TypeData && rx_words[0][15:8] != 0) begin
          frame_words = int'(rx_words[0][24:16]) + 1;
          rx_words[1+frame_words] = rx_words[1+frame_words] ^ 32'h0000_0001;
        end
      end
      // The extra packet goes ahead of the packet and is of another kind, so that the counts are never
      // equal before the packet itself has returned.
      RetExtraSync, RetExtraData: begin
        if (rx_words[0] == SyncCode || (fault == RetExtraData && rx_words[0][31:29] != TypeData))
          rx_words.push_front(data_header(4'h0, 1, 0));
        else rx_words.push_front(SyncCode);
      end
      default: ;
    endcase
    foreach (rx_words[i]) begin
      entry.word = rx_words[i];
      entry.due = cycle + net.delay;
      return_queue.push_back(entry);
    end
    rx_words.delete();
    rx_need = 0;
    rx_packet++;
  endfunction

  // one word from the scheduler's stream output
  function automatic void standin_take(logic [31:0] word);
    rx_words.push_back(word);
    if (rx_words.size() == 1) begin
      if (word == SyncCode) begin
        packet_received();
        return;
      end
      if (!check_ok(word) || (word[31:29] != TypeConfig && word[31:29] != TypeData)) begin
        mismatch($sformatf("stream: word %08h at a packet start is no header", word));
        packet_received();
        return;
      end
      if (word[31:29] == TypeConfig) rx_need = 3 + word[24:20];
      else rx_need = 1 + word[15:8] * (word[24:16] + 1 + 1);
    end
    if (rx_words.size() == rx_need) packet_received();
  endfunction

  // returned stream
  function void standin_return_edge();
    if (!vif.rst_n) begin
      in_valid_q = 1'b0;
      in_data_q = '0;
      return_queue.delete();
      rx_words.delete();
      rx_need = 0;
    end else if (active) begin
      if (vif.in_valid) begin
        if (!vif.in_ready && since_release() > 3) mismatch("stream: in_ready low out of reset");
      end
      if (return_queue.size() > 0 && cycle >= return_queue[0].due && !rng_net.percent(net.gap_percent)) begin
        in_valid_q = 1'b1;
        in_data_q = return_queue[0].word;
        void'(return_queue.pop_front());
      end else begin
        in_valid_q = 1'b0;
      end
    end
  endfunction

  // backpressure at the ingress
  int unsigned out_ready_percent = 100;
  function void standin_ready_edge();
    if (!vif.rst_n) out_ready_q = 1'b0;
    else if (active) out_ready_q = rng_ready.percent(out_ready_percent);
  endfunction

  // random idle inputs
  bit idle_random = 1'b0;
  int idle_pin[NumTiles];
  longint unsigned idle_changed[NumTiles];

  function void idle_negedge();
    if (active) begin
      for (int t = 0; t < NumTiles; t++) begin
        logic next;
        next = vif.tile_idle[t];
        if (idle_pin[t] >= 0) next = idle_pin[t][0];
        else if (idle_random && cycle - idle_changed[t] > 40 && rng_idle.percent(3)) next = !vif.tile_idle[t];
        if (next != vif.tile_idle[t]) begin
          vif.tile_idle[t] = next;
          idle_changed[t] = cycle;
        end
      end
    end
  endfunction
