module tb_tile
  import cpn_model_pkg::*;
  import cpn_tb_pkg::*;
(
  input  int unsigned          core_i,
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 start_i,
  input  logic [NumChains-1:0] scan_in_i,
  output logic [NumChains-1:0] scan_out_o,
  input  logic                 scan_en_i,
  input  logic                 shift_i,
  input  logic                 occ_req_i,
  output logic                 occ_ack_o,
  input  logic                 drain_req_i,
  output logic                 drain_ack_o,
  input  logic                 iso_req_i,
  output logic                 iso_ack_o,
  input  logic                 tile_rst_req_i,
  output logic                 tile_rst_ack_o
);

  timeunit 1ns;
  timeprecision 1ps;

  // The index is a port rather than a parameter, so Verilator builds one tile model for
  // every core instead of one per index.
  int unsigned Core;
  assign Core = core_i;

  typedef enum int {
    OccIdle,
    OccStart,
    OccPulse1,
    OccPulse2,
    OccDone,
    OccRelease,
    OccEnd
  } occ_state_e;

  // chain storage, written by the shift, the capture pulses and the tile reset
  /* verilator lint_off MULTIDRIVEN */
  state_t state;
  /* verilator lint_on MULTIDRIVEN */
  state_t xfill;
  state_t next_base;
  state_t next_heavy;
  state_t prior;
  state_t shifted;
  state_t reset_state;
  longint shift_count;

  bit occ_clk;
  bit ctl_clk;
  logic occ_meta;
  logic occ_sync;
  occ_state_e occ_state;
  int unsigned occ_count;

  logic [2:0] req_meta;
  logic [2:0] req_sync;
  logic [2:0] ack;
  int unsigned wait_count[3];
  bit waiting[3];
  bit isolated;
  int unsigned reset_cycles = 0;
  bit          requests_armed = 1'b0;

  for (genvar chain = 0; chain < NumChains; chain++) begin : g_tail
    assign scan_out_o[chain] = state[chain*ChainLength+ChainLength-1];
  end

  tile_capture #(
    .XHeavy(1'b0)
  ) u_capture (
    .state_i(state),
    .xfill_i(xfill),
    .next_o (next_base)
  );

  tile_capture #(
    .XHeavy(1'b1)
  ) u_capture_heavy (
    .state_i(state),
    .xfill_i(xfill),
    .next_o (next_heavy)
  );

  // A test may hold an acknowledge high or pull it low for as long as it likes, as a slow,
  // stuck or faulty far side would. The handshake behind it runs on unchanged.
  assign occ_ack_o = ((occ_state == OccDone) || (occ_state == OccRelease) ||
                      (occ_state == OccEnd) || tile_knobs[Core].occ_hold) &&
                     !tile_knobs[Core].occ_drop;
  assign drain_ack_o = (ack[0] || tile_knobs[Core].drain_hold) && !tile_knobs[Core].drain_drop;
  assign iso_ack_o = (ack[1] || tile_knobs[Core].iso_hold) && !iso_ack_drop[Core];
  assign tile_rst_ack_o = (ack[2] || tile_knobs[Core].reset_hold) && !tile_knobs[Core].reset_drop;

  always @(tile_rst_ack_o) tile_rst_ack_now[Core] = tile_rst_ack_o;

  // own clocks with a random phase
  initial begin
    real phase;
    occ_clk = 1'b0;
    phase = real'($urandom % 3300) / 1000.0;
    #(phase);
    forever #1.65 occ_clk = ~occ_clk;
  end

  initial begin
    real phase;
    ctl_clk = 1'b0;
    phase = real'($urandom % 4100) / 1000.0;
    #(phase);
    forever #2.05 ctl_clk = ~ctl_clk;
  end

  initial begin
    state = '0;
    xfill = '0;
    shift_count = 0;
    wait (start_i);
    repeat (Core * 17 + 1) void'($urandom);
    state = random_state();
    push_record(TileInit, state, state);
  end

  function automatic void push_record(tile_event_e kind, state_t old_state, state_t new_state);
    tile_record_t record;
    record.kind = kind;
    record.shifts = shift_count;
    record.prior = old_state;
    record.after = new_state;
    record.at = $realtime;
    model.core[Core].records.push_back(record);
  endfunction

  // shift, ignoring power-up values before the first reset
  always @(posedge clk_i) begin
    if (reset_cycles >= 3 && scan_en_i && shift_i) begin
      shifted = state;
      for (int chain = 0; chain < NumChains; chain++) begin
        shifted[chain*ChainLength+:ChainLength] = {
          state[chain*ChainLength+:ChainLength-1], scan_in_i[chain]
        };
      end
      state <= shifted;
      shift_count <= shift_count + 1;
      tile_shifts[Core] <= tile_shifts[Core] + 1;
    end
  end

  // a tile still running inference must never see scan activity

  always @(posedge clk_i) begin
    if (!rst_ni && reset_cycles < 3) reset_cycles <= reset_cycles + 1;
    // the tile requests fall on the fourth edge of the reset, one after the scan port
    requests_armed <= reset_cycles >= 3;
    if (reset_cycles >= 3 && !isolated && (scan_en_i || shift_i || occ_req_i)) begin
      check_fail($sformatf("tile %0d not isolated sees scan_en %0b shift %0b occ_req %0b", Core,
                           scan_en_i, shift_i, occ_req_i));
    end
  end

  // the bus domain forgets its queued words, so the model takes the chains from here once
  // the reset is over
  always @(posedge rst_ni) begin
    if (start_i && reset_cycles >= 3) push_record(TileResync, state, state);
  end

  always @(posedge clk_i) begin
    if (tile_resync_request[Core]) begin
      push_record(TileResync, state, state);
      tile_resync_request[Core] = 1'b0;
    end
  end

  // on-chip clock controller, four-phase with two functional pulses. The far-side models come
  // out of reset with the system, so power-up values on the requests pass unseen.
  always @(posedge occ_clk) begin
    occ_meta <= occ_req_i && reset_cycles >= 3;
    occ_sync <= occ_meta;
    case (occ_state)
      OccIdle: begin
        if (occ_sync && reset_cycles >= 3 && !tile_knobs[Core].occ_dead) begin
          if (tile_knobs[Core].occ_rise > 0) begin
            occ_count <= tile_knobs[Core].occ_rise;
            occ_state <= OccStart;
          end else begin
            xfill <= random_state();
            occ_state <= OccPulse1;
          end
        end
      end
      OccStart: begin
        if (occ_count > 1) begin
          occ_count <= occ_count - 1;
        end else begin
          xfill <= random_state();
          occ_state <= OccPulse1;
        end
      end
      OccPulse1: begin
        if (scan_en_i) check_fail($sformatf("tile %0d capture pulse with scan enable high", Core));
        prior <= state;
        state <= tile_knobs[Core].xheavy ? next_heavy : next_base;
        xfill <= random_state();
        occ_state <= OccPulse2;
      end
      OccPulse2: begin
        if (scan_en_i) check_fail($sformatf("tile %0d capture pulse with scan enable high", Core));
        state <= tile_knobs[Core].xheavy ? next_heavy : next_base;
        occ_state <= OccDone;
      end
      OccDone: begin
        push_record(TileCapture, prior, state);
        tile_captures[Core]++;
        occ_state <= OccRelease;
      end
      OccRelease: begin
        if (!occ_sync) begin
          occ_count <= tile_knobs[Core].occ_fall;
          occ_state <= (tile_knobs[Core].occ_fall > 0) ? OccEnd : OccIdle;
        end
      end
      OccEnd: begin
        if (occ_count > 1) occ_count <= occ_count - 1;
        else occ_state <= OccIdle;
      end
      default: occ_state <= OccIdle;
    endcase
  end

  initial begin
    occ_state = OccIdle;
    occ_count = 0;
    occ_meta = 1'b0;
    occ_sync = 1'b0;
  end

  // fabric (drain) and power controller (isolation, tile reset)
  initial begin
    ack = '0;
    req_meta = '0;
    req_sync = '0;
    isolated = 1'b0;
    for (int i = 0; i < 3; i++) begin
      waiting[i] = 1'b0;
      wait_count[i] = 0;
    end
  end

  function automatic int unsigned handshake_delay(int unsigned index, bit rising);
    int fall;
    fall = (index == 0) ? tile_knobs[Core].drain_fall :
           (index == 1) ? tile_knobs[Core].iso_fall : tile_knobs[Core].reset_fall;
    if (!rising && fall >= 0) return fall;
    case (index)
      0: return random_range(tile_knobs[Core].drain_min, tile_knobs[Core].drain_max);
      1: return random_range(tile_knobs[Core].iso_min, tile_knobs[Core].iso_max);
      default: return random_range(tile_knobs[Core].reset_min, tile_knobs[Core].reset_max);
    endcase
  endfunction

  always @(posedge ctl_clk) begin
    req_meta <= requests_armed ? {tile_rst_req_i, iso_req_i, drain_req_i} : 3'b000;
    req_sync <= req_meta;
    for (int i = 0; i < 3; i++) begin
      if (req_sync[i] != ack[i]) begin
        if (!waiting[i]) begin
          waiting[i] = 1'b1;
          wait_count[i] = handshake_delay(i, req_sync[i]);
        end else if (wait_count[i] > 0) begin
          wait_count[i]--;
        end else if (!(i == 0 && req_sync[i] && tile_knobs[Core].drain_never)) begin
          waiting[i] = 1'b0;
          ack[i] <= req_sync[i];
          if (i == 1) begin
            isolated <= req_sync[i];
            if (req_sync[i]) tile_isolations[Core]++;
            if (!req_sync[i] && scan_en_i) begin
              check_fail($sformatf("tile %0d isolation dropped with scan enable high", Core));
            end
          end
          if (i == 2 && req_sync[i]) begin
            if (!isolated) check_fail($sformatf("tile %0d reset while not isolated", Core));
            reset_state = random_state();
            push_record(TileReset, state, reset_state);
            state <= reset_state;
            tile_resets[Core]++;
          end
        end
      end else begin
        waiting[i] = 1'b0;
      end
    end
  end

endmodule
