`include "cpn_assert.svh"

module cpn_sched_return
  import cpn_pkg::WordW;
  import cpn_pkg::CheckW;
  import cpn_pkg::SyncWord;
  import cpn_pkg::CrcInit;
  import cpn_pkg::PktConfig;
  import cpn_pkg::PktData;
  import cpn_pkg::FrameLenW;
  import cpn_pkg::FrameCountW;
  import cpn_pkg::RecordCountW;
  import cpn_pkg::data_hdr_t;
  import cpn_pkg::cfg_hdr_t;
  import cpn_pkg::header_check;
  import cpn_sched_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // egress stream of the network
  input  logic [WordW-1:0]          in_data_i,
  input  logic                      in_valid_i,
  output logic                      in_ready_o,

  // packets sent by the rewriter
  input  pkt_count_t                sent_i,
  input  logic [RunNumberW-1:0]     run_i,

  // wait control
  input  logic                      clear_i,
  input  logic                      start_i,
  input  logic                      wait_i,
  input  logic                      drain_i,
  input  logic [ReturnTimeoutW-1:0] timeout_i,
  output logic                      done_o,
  output error_e                    status_o
);

  localparam int unsigned DiffW = ReturnCountW + 1;
  localparam int unsigned NumKinds = 3;
  localparam logic [DiffW-1:0] DiffMax = {1'b0, {(DiffW - 1){1'b1}}};
  localparam logic [DiffW-1:0] DiffMin = {1'b1, {(DiffW - 1){1'b0}}};

  typedef enum logic [2:0] {
    StSearch,
    StHead,
    StCfgGlobal,
    StCfgRecord,
    StCfgCrc,
    StDataPayload,
    StDataCrc
  } frame_state_e;

  // always ready
  assign in_ready_o = rst_ni;

  // input register
  logic             in_valid_q;
  logic [WordW-1:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_data_q <= '0;
    end else begin
      in_valid_q <= in_valid_i && in_ready_o;
      if (in_valid_i) begin
        in_data_q <= in_data_i;
      end
    end
  end

  // framer
  frame_state_e            state_q;
  frame_state_e            state_d;
  logic [WordW-1:0]        crc_q;
  logic [WordW-1:0]        crc_d;
  logic [WordW-1:0]        crc_in;
  logic [WordW-1:0]        crc_next;
  logic [RecordCountW-1:0] records_q;
  logic [RecordCountW-1:0] records_d;
  logic [FrameLenW-1:0]    frame_len_q;
  logic [FrameLenW-1:0]    frame_len_d;
  logic [FrameLenW-1:0]    words_q;
  logic [FrameLenW-1:0]    words_d;
  logic [FrameCountW-1:0]  frames_q;
  logic [FrameCountW-1:0]  frames_d;

  logic       is_sync;
  logic       check_ok;
  logic       marked_q;
  logic       marker;
  /* verilator lint_off UNUSEDSIGNAL */  // type, length and count fields only
  data_hdr_t  data_hdr;
  cfg_hdr_t   cfg_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  pkt_count_t returned;
  logic       header_fault;
  logic       crc_word;

  assign data_hdr = data_hdr_t'(in_data_q);
  assign cfg_hdr = cfg_hdr_t'(in_data_q);
  assign is_sync = (in_data_q == SyncWord);
  assign check_ok = (header_check(in_data_q[WordW-1:CheckW]) == in_data_q[CheckW-1:0]);

  // Words of an earlier run can still come back, so nothing is counted or
  // checked until the global word of this run's marker.
  assign marker = in_valid_q && !marked_q && (state_q == StCfgGlobal)
      && (in_data_q[WordW-1-:RunNumberW] == run_i);

  // a CONFIG packet's CRC starts at its header, a frame's at its first payload word
  assign crc_in = (state_q == StHead) ? CrcInit : crc_q;

  cpn_crc32 u_crc (
    .crc_i (crc_in),
    .word_i(in_data_q),
    .crc_o (crc_next)
  );

  always_comb begin
    state_d = state_q;
    crc_d = crc_q;
    records_d = records_q;
    frame_len_d = frame_len_q;
    words_d = words_q;
    frames_d = frames_q;
    returned = '0;
    header_fault = 1'b0;
    crc_word = 1'b0;

    unique case (state_q)
      StSearch: begin
        if (is_sync) begin
          returned.sync = marked_q;
          state_d = StHead;
        end
      end
      StHead: begin
        // the counters load from every word here and matter only after a good header
        crc_d = (cfg_hdr.ptype == PktConfig) ? crc_next : CrcInit;
        records_d = cfg_hdr.record_count;
        frame_len_d = data_hdr.frame_len_m1;
        words_d = data_hdr.frame_len_m1;
        frames_d = data_hdr.frame_count;
        if (is_sync) begin
          returned.sync = marked_q;
        end else if (!marked_q) begin
          // only a marker's header is framed before the marker
          if (check_ok && (cfg_hdr.ptype == PktConfig) && (cfg_hdr.record_count == '0)) begin
            state_d = StCfgGlobal;
          end else begin
            state_d = StSearch;
          end
        end else if (!check_ok) begin
          header_fault = 1'b1;
          state_d = StSearch;
        end else if (cfg_hdr.ptype == PktConfig) begin
          returned.cfg = 1'b1;
          state_d = StCfgGlobal;
        end else if (data_hdr.ptype == PktData) begin
          returned.data = 1'b1;
          if (data_hdr.frame_count != '0) begin
            state_d = StDataPayload;
          end
        end else begin
          header_fault = 1'b1;
          state_d = StSearch;
        end
      end
      StCfgGlobal: begin
        crc_d = crc_next;
        if (marked_q || marker) begin
          returned.sync = marker;
          returned.cfg = marker;
          state_d = (records_q == '0) ? StCfgCrc : StCfgRecord;
        end else if (is_sync) begin
          state_d = StHead;
        end else begin
          state_d = StSearch;
        end
      end
      StCfgRecord: begin
        crc_d = crc_next;
        records_d = records_q - 1'b1;
        if (records_q == RecordCountW'(1)) begin
          state_d = StCfgCrc;
        end
      end
      StCfgCrc: begin
        crc_word = 1'b1;
        state_d = StHead;
      end
      StDataPayload: begin
        crc_d = crc_next;
        words_d = words_q - 1'b1;
        if (words_q == '0) begin
          state_d = StDataCrc;
        end
      end
      StDataCrc: begin
        crc_word = 1'b1;
        crc_d = CrcInit;
        words_d = frame_len_q;
        frames_d = frames_q - 1'b1;
        state_d = (frames_q == FrameCountW'(1)) ? StHead : StDataPayload;
      end
      default: begin
        state_d = StSearch;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= 1'b0;
      state_q <= StSearch;
      crc_q <= CrcInit;
      records_q <= '0;
      frame_len_q <= '0;
      words_q <= '0;
      frames_q <= '0;
    end else if (clear_i) begin
      marked_q <= 1'b0;
      state_q <= StSearch;
      crc_q <= CrcInit;
    end else if (in_valid_q) begin
      marked_q <= marked_q || marker;
      state_q <= state_d;
      crc_q <= crc_d;
      records_q <= records_d;
      frame_len_q <= frame_len_d;
      words_q <= words_d;
      frames_q <= frames_d;
    end
  end

  // framer events
  pkt_count_t       returned_q;
  logic             header_fault_q;
  logic             crc_check_q;
  logic [WordW-1:0] crc_expect_q;
  logic [WordW-1:0] crc_seen_q;
  logic             idle_q;
  logic             idle_delay_q;
  logic             framer_idle;

  assign framer_idle = (state_q == StHead) || (state_q == StSearch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
      header_fault_q <= 1'b0;
      crc_check_q <= 1'b0;
      crc_expect_q <= '0;
      crc_seen_q <= '0;
      idle_q <= 1'b1;
      idle_delay_q <= 1'b1;
    end else begin
      returned_q <= (in_valid_q && !clear_i) ? returned : '0;
      header_fault_q <= in_valid_q && !clear_i && header_fault;
      crc_check_q <= in_valid_q && !clear_i && crc_word;
      if (in_valid_q && crc_word) begin
        crc_expect_q <= ~crc_q;
        crc_seen_q <= in_data_q;
      end
      // delayed to line up with the equal flag of the same word
      idle_q <= framer_idle;
      idle_delay_q <= idle_q;
    end
  end

  // sent less returned, by kind, saturating
  logic [NumKinds-1:0]            sent_kind;
  logic [NumKinds-1:0]            returned_kind;
  logic [NumKinds-1:0][DiffW-1:0] diff_q;
  logic [NumKinds-1:0]            diff_up;
  logic [NumKinds-1:0]            diff_down;
  logic [NumKinds-1:0]            diff_at_max;
  logic [NumKinds-1:0]            diff_at_min;
  logic                           overflow_q;

  assign sent_kind = {sent_i.sync, sent_i.cfg, sent_i.data};
  assign returned_kind = {returned_q.sync, returned_q.cfg, returned_q.data};

  for (genvar k = 0; k < NumKinds; k++) begin : g_kind
    assign diff_up[k] = sent_kind[k] && !returned_kind[k];
    assign diff_down[k] = returned_kind[k] && !sent_kind[k];
    assign diff_at_max[k] = (diff_q[k] == DiffMax);
    assign diff_at_min[k] = (diff_q[k] == DiffMin);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        diff_q[k] <= '0;
      end else if (clear_i) begin
        diff_q[k] <= DiffW'(sent_kind[k]);
      end else if (diff_up[k] && !diff_at_max[k]) begin
        diff_q[k] <= diff_q[k] + 1'b1;
      end else if (diff_down[k] && !diff_at_min[k]) begin
        diff_q[k] <= diff_q[k] - 1'b1;
      end
    end
  end

  // A saturated count can no longer show equal counts, so the wait then ends
  // only on the timeout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      overflow_q <= 1'b0;
    end else if (|(diff_up & diff_at_max)) begin
      overflow_q <= 1'b1;
    end
  end

  // count flags and faults
  logic equal_q;
  logic extra_q;
  logic fault_q;
  logic seen_q;
  logic crc_bad;
  logic any_negative;

  assign crc_bad = crc_check_q && (crc_seen_q != crc_expect_q);

  always_comb begin
    any_negative = 1'b0;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      any_negative |= diff_q[k][DiffW-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      equal_q <= 1'b1;
      extra_q <= 1'b0;
      fault_q <= 1'b0;
      seen_q <= 1'b0;
    end else if (clear_i) begin
      equal_q <= 1'b1;
      extra_q <= 1'b0;
      fault_q <= 1'b0;
      seen_q <= 1'b0;
    end else begin
      equal_q <= (diff_q == '0) && !overflow_q;
      extra_q <= extra_q || any_negative;
      if (start_i) begin
        fault_q <= 1'b0;
        seen_q <= 1'b0;
      end else begin
        fault_q <= fault_q || header_fault_q || crc_bad;
        seen_q <= seen_q || (in_valid_q && marked_q) || marker;
      end
    end
  end

  // wait and timer
  logic                      waiting_q;
  logic                      armed_q;
  logic [ReturnTimeoutW-1:0] timer_q;
  logic                      expired_q;
  logic                      finish;
  error_e                    outcome;

  // A fault or an extra packet seen before the wait ends it as soon as it is
  // judged, which is from its second cycle on, once the sent pulses up to the
  // wait have reached the equal flag. The error sequence waits for equal
  // counts or the timeout only.
  always_comb begin
    finish = 1'b0;
    outcome = ErrNone;
    if (!drain_i && fault_q) begin
      finish = 1'b1;
      outcome = ErrReturnCrc;
    end else if (!drain_i && extra_q) begin
      finish = 1'b1;
      outcome = ErrReturnExtra;
    end else if (equal_q && idle_delay_q) begin
      finish = 1'b1;
    end else if (expired_q) begin
      finish = 1'b1;
      outcome = seen_q ? ErrReturnMissing : ErrReturnTimeout;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      armed_q <= 1'b0;
      timer_q <= '0;
      expired_q <= 1'b0;
      done_o <= 1'b0;
      status_o <= ErrNone;
    end else begin
      done_o <= 1'b0;
      if (clear_i || start_i) begin
        waiting_q <= 1'b0;
        armed_q <= 1'b0;
      end else if (wait_i) begin
        waiting_q <= 1'b1;
        armed_q <= 1'b0;
        timer_q <= '0;
        expired_q <= 1'b0;
      end else if (waiting_q) begin
        armed_q <= 1'b1;
        if (in_valid_q) begin
          timer_q <= '0;
          expired_q <= 1'b0;
        end else if (!expired_q) begin
          if (timer_q == timeout_i) begin
            expired_q <= 1'b1;
          end else begin
            timer_q <= timer_q + 1'b1;
          end
        end
        if (armed_q && finish) begin
          waiting_q <= 1'b0;
          armed_q <= 1'b0;
          done_o <= 1'b1;
          status_o <= outcome;
        end
      end
    end
  end

  // ready exactly when out of reset, compared as sampled as in the read DMA
  `CPN_ASSERT(InReadyHigh, in_ready_o == rst_ni, clk_i, rst_ni)

  // counts saturate instead of wrapping, and a saturated count is flagged
  for (genvar k = 0; k < NumKinds; k++) begin : g_count_checks
    `CPN_ASSERT(DiffNoWrapUp, diff_at_max[k] && !clear_i |=> diff_q[k] != DiffMin, clk_i, rst_ni)
    `CPN_ASSERT(DiffNoWrapDown, diff_at_min[k] && !clear_i |=> diff_q[k] != DiffMax, clk_i, rst_ni)
    `CPN_ASSERT(DiffFlagged, diff_up[k] && diff_at_max[k] && !clear_i |=> overflow_q, clk_i, rst_ni)
  end

  // nothing is counted, checked or seen before the run's marker
  `CPN_ASSERT(CountAfterMarker, returned_q != '0 |-> marked_q, clk_i, rst_ni)
  `CPN_ASSERT(FaultAfterMarker, fault_q || seen_q || header_fault_q || crc_check_q |-> marked_q,
              clk_i, rst_ni)
  `CPN_ASSERT(MarkerCountsOnce, returned_q.sync && returned_q.cfg |-> $rose(marked_q), clk_i, rst_ni)
  `CPN_ASSERT(MarkerKept, marked_q && !clear_i |=> marked_q, clk_i, rst_ni)
  `CPN_ASSERT(ClearForgetsMarker, clear_i |=> !marked_q && returned_q == '0, clk_i, rst_ni)
  `CPN_ASSERT(SearchBeforeMarker, !marked_q |-> state_q inside {StSearch, StHead, StCfgGlobal},
              clk_i, rst_ni)

  // outcome
  `CPN_ASSERT(DoneInWait, done_o |-> $past(waiting_q && armed_q), clk_i, rst_ni)
  `CPN_ASSERT(DonePulse, done_o |=> !done_o, clk_i, rst_ni)
  `CPN_ASSERT(ArmedInWait, armed_q |-> waiting_q, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(StatusKnown, status_o, clk_i, rst_ni)
  `CPN_ASSERT(FramerState, state_q inside {StSearch, StHead, StCfgGlobal, StCfgRecord, StCfgCrc,
                                           StDataPayload, StDataCrc}, clk_i, rst_ni)

  `CPN_COVER(ReturnCrcFault, done_o && (status_o == ErrReturnCrc), clk_i, rst_ni)
  `CPN_COVER(ReturnExtra, done_o && (status_o == ErrReturnExtra), clk_i, rst_ni)
  `CPN_COVER(ReturnMissing, done_o && (status_o == ErrReturnMissing), clk_i, rst_ni)
  `CPN_COVER(ReturnTimeout, done_o && (status_o == ErrReturnTimeout), clk_i, rst_ni)
  `CPN_COVER(ReturnDrained, done_o && drain_i, clk_i, rst_ni)
  `CPN_COVER(ReturnFaultBeforeWait, wait_i && fault_q, clk_i, rst_ni)
  `CPN_COVER(ReturnIgnoredBeforeMarker, in_valid_q && !marked_q && waiting_q, clk_i, rst_ni)
  `CPN_COVER(ReturnMarkerNotRun, in_valid_q && !marked_q && (state_q == StCfgGlobal) && !marker,
             clk_i, rst_ni)

`ifdef FORMAL
  logic [NumKinds-1:0] f_at_max_q;
  logic [NumKinds-1:0] f_at_min_q;

  initial f_at_max_q = '0;
  initial f_at_min_q = '0;

  always @(posedge clk_i) begin
    f_at_max_q <= clear_i ? '0 : diff_at_max;
    f_at_min_q <= clear_i ? '0 : diff_at_min;
    if (rst_ni) begin
      f_ready: assert (in_ready_o == rst_ni);
      f_armed: assert (!armed_q || waiting_q);
      f_no_wrap: assert (((f_at_max_q & diff_at_min) | (f_at_min_q & diff_at_max)) == '0);
    end
  end
`endif

endmodule
