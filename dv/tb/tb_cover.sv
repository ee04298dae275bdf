module tb_cover
  import cpn_model_pkg::*;
  import cpn_tb_pkg::*;
#(
  parameter int unsigned NumCores = 2
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                tile_ctl_rst_ni,
  input logic                in_valid_i,
  input logic                in_ready_i,
  input int unsigned         width_i,
  input logic [NumCores-1:0] occ_req_i,
  input logic [NumCores-1:0] occ_ack_i,
  input logic [NumCores-1:0] drain_req_i,
  input logic [NumCores-1:0] drain_ack_i,
  input logic [NumCores-1:0] iso_req_i,
  input logic [NumCores-1:0] iso_ack_i,
  input logic [NumCores-1:0] tile_rst_req_i,
  input logic [NumCores-1:0] tile_rst_ack_i,
  input logic                pclk_i,
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic [12:0]         paddr_i,
  input logic [31:0]         pwdata_i,
  input logic [31:0]         prdata_i,
  input logic                pready_i,
  input logic                pslverr_i
);

  timeunit 1ns;
  timeprecision 1ps;

  typedef enum int {
    TileIdle,
    TileDrain,
    TileIsolate,
    TileIsolated,
    TileCapture,
    TileReset,
    TileReleaseIsolation,
    TileReleaseDrain
  } tile_state_e;

  typedef enum int {
    ResetBus,
    ResetTileCtl
  } reset_e;

  // sampled values of the covergroups
  int unsigned   sample_width;
  mode_e         sample_mode;
  int unsigned   sample_span;
  reset_e        sample_reset;
  tile_state_e   sample_state;

  covergroup cg_width_mode;
    cp_width: coverpoint sample_width {bins w8 = {8}; bins w16 = {16}; bins w32 = {32};}
    cp_mode: coverpoint sample_mode {bins stream = {ModeStream}; bins compare = {ModeCompare};}
    width_mode: cross cp_width, cp_mode;
  endgroup

  // bus transfers that carry bits of one field at width 8
  covergroup cg_field_span8;
    cp_span: coverpoint sample_span {bins one = {1}; bins two = {2}; bins three = {3};}
  endgroup

  covergroup cg_reset_tile;
    cp_reset: coverpoint sample_reset {bins bus = {ResetBus}; bins tile_ctl = {ResetTileCtl};}
    cp_state: coverpoint sample_state {
      bins idle = {TileIdle};
      bins drain = {TileDrain};
      bins isolate = {TileIsolate};
      bins isolated = {TileIsolated};
      bins capture = {TileCapture};
      bins tile_reset = {TileReset};
      bins release_isolation = {TileReleaseIsolation};
      bins release_drain = {TileReleaseDrain};
    }
    reset_state: cross cp_reset, cp_state;
  endgroup

  cg_width_mode  width_mode = new;
  cg_field_span8 field_span8 = new;
  cg_reset_tile  reset_tile = new;

  // tile-control step as the tile's ports show it
  logic        [NumCores-1:0] tested_q;
  tile_state_e                tile_state[NumCores];

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      if (occ_req_i[c]) tile_state[c] = TileCapture;
      else if (tile_rst_req_i[c] || tile_rst_ack_i[c]) tile_state[c] = TileReset;
      else if (iso_req_i[c] && iso_ack_i[c]) tile_state[c] = TileIsolated;
      else if (iso_req_i[c]) tile_state[c] = TileIsolate;
      else if (iso_ack_i[c]) tile_state[c] = TileReleaseIsolation;
      else if (drain_req_i[c] || drain_ack_i[c]) begin
        tile_state[c] = tested_q[c] ? TileReleaseDrain : TileDrain;
      end else tile_state[c] = TileIdle;
    end
  end

  tile_state_e state_q[NumCores];
  logic        rst_q;
  logic        tile_ctl_rst_q;

  always @(posedge clk_i) begin
    for (int c = 0; c < NumCores; c++) begin
      if (iso_req_i[c] && iso_ack_i[c]) tested_q[c] <= 1'b1;
      else if (!drain_req_i[c] && !drain_ack_i[c]) tested_q[c] <= 1'b0;
      state_q[c] <= tile_state[c];
    end
    rst_q <= rst_ni;
    tile_ctl_rst_q <= tile_ctl_rst_ni;
  end

  // the reset edge against each tile's step just before it
  always @(negedge rst_ni or negedge tile_ctl_rst_ni) begin
    if (model != null && rst_q && tile_ctl_rst_q) begin
      sample_reset = !rst_ni ? ResetBus : ResetTileCtl;
      for (int c = 0; c < NumCores; c++) begin
        sample_state = state_q[c];
        reset_tile.sample();
      end
    end
  end

  // model snapshots, taken between edges so that every update of the edge is in
  logic             model_ready = 1'b0;
  longint           in_bits_q     [NumCores];
  int unsigned      stale_count_q;
  layout_t          active_q;
  layout_t          pending_q;
  ingress_state_e   ingress_q;
  logic             synced_q;
  logic             header_lost_q;
  logic             config_last_q;
  int unsigned      packets_q;
  int unsigned      presented_width_q;

  // one-cycle events for the cover properties
  logic             stale_no_layout;
  logic             stale_unknown_epoch;
  logic             stale_pending_length;
  logic             stale_active_length;
  logic             stale_behind_config;
  logic             config_rejected;
  logic             config_rejected_with_set;
  logic             sync_after_header_error;
  logic             loss_reject_retired;
  logic             loss_resync_retired;
  logic             xheavy_capture;
  logic             capture_stall;

  always @(negedge clk_i) begin
    bit        [ 3:0] epoch;
    int unsigned      first;
    int unsigned      last;
    logic             stale;
    logic             crc_word_taken;
    stale_no_layout <= 1'b0;
    stale_unknown_epoch <= 1'b0;
    stale_pending_length <= 1'b0;
    stale_active_length <= 1'b0;
    stale_behind_config <= 1'b0;
    config_rejected <= 1'b0;
    config_rejected_with_set <= 1'b0;
    sync_after_header_error <= 1'b0;
    loss_reject_retired <= 1'b0;
    loss_resync_retired <= 1'b0;
    model_ready <= model != null;
    if (model != null && model_ready) begin
      // payload bits taken by a core since the last edge
      for (int c = 0; c < NumCores; c++) begin
        if (model.core_on[c] && model.core[c].in_bits > in_bits_q[c]) begin
          sample_width = presented_width_q;
          sample_mode = model.active.field[c].mode;
          width_mode.sample();
          if (presented_width_q == 8) begin
            first = model.active.field[c].offset / 8;
            last = (model.active.field[c].offset + model.active.field[c].width - 1) / 8;
            sample_span = last - first + 1;
            field_span8.sample();
          end
        end
      end

      // stale DATA headers, told apart by the header word still in the window
      stale = model.stale_count != stale_count_q && model.stale_count != 0;
      epoch = model.window[28:25];
      if (stale) begin
        if (!active_q.valid && !pending_q.valid) stale_no_layout <= 1'b1;
        else if (pending_q.valid && epoch == pending_q.epoch) begin
          stale_pending_length <= 1'b1;
        end else if (active_q.valid && epoch == active_q.epoch) begin
          stale_active_length <= 1'b1;
        end else stale_unknown_epoch <= 1'b1;
        stale_behind_config <= config_last_q;
      end

      // CONFIG outcome at its CRC word
      crc_word_taken = ingress_q == InConfigCrc && model.state != InConfigCrc;
      if (crc_word_taken && !model.config_accepted
          && !(model.active.valid && model.active.epoch == model.staged.epoch)) begin
        config_rejected <= 1'b1;
        config_rejected_with_set <= active_q.valid || pending_q.valid;
      end
      // a CONFIG that is not committed retires the active set of its source
      if (crc_word_taken && model.active.retired && !active_q.retired) begin
        loss_reject_retired <= 1'b1;
      end
      if (crc_word_taken) config_last_q <= 1'b1;
      else if (model.packet_count != packets_q) config_last_q <= 1'b0;

      // synchronization lost to a header error, then found again
      if (synced_q && !model.synced && rst_ni) header_lost_q <= 1'b1;
      if (!rst_ni) header_lost_q <= 1'b0;
      if (!synced_q && model.synced && header_lost_q) begin
        sync_after_header_error <= 1'b1;
        loss_resync_retired <= model.active.retired && !active_q.retired;
        header_lost_q <= 1'b0;
      end

      for (int c = 0; c < NumCores; c++) in_bits_q[c] <= model.core[c].in_bits;
      stale_count_q <= model.stale_count;
      active_q <= model.active;
      pending_q <= model.pending;
      ingress_q <= model.state;
      synced_q <= model.synced;
      packets_q <= model.packet_count;
    end
    presented_width_q <= width_i;
  end

  // captures of compare cores whose tile has the X-heavy capture function
  always @(posedge clk_i) begin
    xheavy_capture <= 1'b0;
    if (model != null) begin
      for (int c = 0; c < NumCores; c++) begin
        if (occ_req_i[c] && occ_ack_i[c] && tile_knobs[c].xheavy && model.core_on[c]
            && model.core[c].mode == ModeCompare) begin
          xheavy_capture <= 1'b1;
        end
      end
    end
  end

  assign capture_stall = in_valid_i && !in_ready_i && (occ_req_i != '0) && rst_ni;

  // register launch refusals at the APB port
  localparam logic [12:0] AddrStageFirst = 13'h100;
  localparam logic [12:0] AddrStageLast = 13'h1FC;
  localparam logic [12:0] AddrLaunch = 13'h108;
  localparam logic [12:0] AddrLaunchStatus = 13'h10C;

  logic       launch_waiting_q;
  logic [2:0] stage_epoch_q;
  logic       launch_write_refused;
  logic       stage_write_refused;
  logic       launch_refused_pending;
  logic       launch_refused_active_epoch;
  logic       apb_done;

  assign apb_done = psel_i && penable_i && pready_i;

  always @(posedge pclk_i) begin
    launch_write_refused <= 1'b0;
    stage_write_refused <= 1'b0;
    launch_refused_pending <= 1'b0;
    launch_refused_active_epoch <= 1'b0;
    if (!rst_ni) launch_waiting_q <= 1'b0;
    else if (apb_done && model != null) begin
      if (pwrite_i && paddr_i == AddrLaunch && pwdata_i[0]) begin
        if (!pslverr_i) launch_waiting_q <= 1'b1;
        else if (launch_waiting_q) launch_write_refused <= 1'b1;
      end else if (pwrite_i && paddr_i >= AddrStageFirst && paddr_i <= AddrStageLast) begin
        if (pslverr_i && launch_waiting_q) stage_write_refused <= 1'b1;
        if (!pslverr_i && paddr_i == AddrStageFirst) stage_epoch_q <= pwdata_i[2:0];
      end else if (!pwrite_i && paddr_i == AddrLaunchStatus && launch_waiting_q && !prdata_i[0]) begin
        launch_waiting_q <= 1'b0;
        if (prdata_i[2] && model.pending.valid) launch_refused_pending <= 1'b1;
        else if (prdata_i[2] && model.active.valid && model.active.epoch == {1'b1, stage_epoch_q}) begin
          launch_refused_active_epoch <= 1'b1;
        end
      end
    end
  end

  // cover points of the test plan
  StaleNoLayout: cover property (@(posedge clk_i) stale_no_layout);
  StaleUnknownEpoch: cover property (@(posedge clk_i) stale_unknown_epoch);
  StalePendingLength: cover property (@(posedge clk_i) stale_pending_length);
  StaleActiveLength: cover property (@(posedge clk_i) stale_active_length);
  StaleBehindConfig: cover property (@(posedge clk_i) stale_behind_config);
  LossConfigRejected: cover property (@(posedge clk_i) config_rejected_with_set);
  LossSyncAfterHeaderError: cover property (@(posedge clk_i) sync_after_header_error);
  LossRejectRetiresSets: cover property (@(posedge clk_i) loss_reject_retired);
  LossResyncRetiresSets: cover property (@(posedge clk_i) loss_resync_retired);
  LaunchRefusedPending: cover property (@(posedge pclk_i) launch_refused_pending);
  LaunchRefusedActiveEpoch: cover property (@(posedge pclk_i) launch_refused_active_epoch);
  LaunchWriteRefused: cover property (@(posedge pclk_i) launch_write_refused);
  StageWriteRefused: cover property (@(posedge pclk_i) stage_write_refused);
  XHeavyCompareCapture: cover property (@(posedge clk_i) xheavy_capture);
  CaptureStall: cover property (@(posedge clk_i) capture_stall);

endmodule

bind tb_top tb_cover #(
  .NumCores(NumCores)
) u_cover (
  .clk_i                (bus.clk),
  .rst_ni               (bus.rst_n),
  .tile_ctl_rst_ni      (bus.tile_ctl_rst_n),
  .in_valid_i           (in_valid),
  .in_ready_i           (in_ready),
  .width_i              (tx_current.width),
  .occ_req_i            (occ_req),
  .occ_ack_i            (occ_ack),
  .drain_req_i          (drain_req),
  .drain_ack_i          (drain_ack),
  .iso_req_i            (iso_req),
  .iso_ack_i            (iso_ack),
  .tile_rst_req_i       (tile_rst_req),
  .tile_rst_ack_i       (tile_rst_ack),
  .pclk_i               (bus.pclk),
  .psel_i               (bus.psel),
  .penable_i            (bus.penable),
  .pwrite_i             (bus.pwrite),
  .paddr_i              (bus.paddr),
  .pwdata_i             (bus.pwdata),
  .prdata_i             (bus.prdata),
  .pready_i             (bus.pready),
  .pslverr_i            (bus.pslverr)
);
