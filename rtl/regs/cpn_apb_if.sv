`include "cpn_assert.svh"

module cpn_apb_if
  import cpn_pkg::*;
#(
    parameter int unsigned SyncStages = 2
) (
    // apb
    input  logic                pclk_i,
    input  logic                presetn_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [RegAddrW-1:0] paddr_i,
    input  logic [   WordW-1:0] pwdata_i,
    output logic [   WordW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // bus domain
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     bus_rst_ni,
    output reg_req_t req_o,
    output logic     req_valid_o,
    input  logic     req_ready_i,
    input  reg_rsp_t rsp_i,
    input  logic     rsp_valid_i
);

  localparam int unsigned RefillEdges = SyncStages + 3;
  localparam int unsigned RefillW = $clog2(RefillEdges + 1);

  typedef enum logic [1:0] {
    ApbIdle = 2'd0,
    ApbWait = 2'd1,
    ApbDone = 2'd2
  } apb_state_e;

  // apb side
  apb_state_e               apb_state_q;
  apb_state_e               apb_state_d;
  logic                     cross_req_q;
  logic                     cross_req_d;
  reg_req_t                 hold_req_q;
  logic                     hold_load;
  logic                     ack_sync;
  logic                     drop_sync;
  logic                     busy_sync;
  logic       [RefillW-1:0] refill_q;
  logic                     refilled;
  logic                     crossing_free;
  logic                     bus_reset_sync;
  logic                     req_clean;
  logic                     pready_d;
  logic                     pslverr_d;
  logic       [  WordW-1:0] prdata_d;
  logic                     pready_q;
  logic                     pslverr_q;
  logic       [  WordW-1:0] prdata_q;

  // bus side
  logic                     bus_ack;
  logic                     bus_drop;
  logic                     bus_busy;
  reg_rsp_t                 bus_answer;

  // The request fields and the answer cross without synchronizers. Each is
  // written only while its side's handshake bit is low and is read only
  // while that bit is high, so the paths are timed with a max-delay limit.

  // The bus reset flag clears at the first edge after the bus reset with no
  // request up, without waiting for the status bits. An apb reset presets
  // them, and waiting for them would stretch the error window after
  // power-up by their refill.
  cpn_cross_status #(
      .SyncStages(SyncStages)
  ) u_status (
      .clk_i           (pclk_i),
      .rst_ni          (presetn_i),
      .bus_rst_ni      (bus_rst_ni),
      .cross_req_i     (cross_req_q),
      .flag_clear_i    (~cross_req_q),
      .ack_i           (bus_ack),
      .drop_i          (bus_drop),
      .busy_i          (bus_busy),
      .ack_sync_o      (ack_sync),
      .drop_sync_o     (drop_sync),
      .busy_sync_o     (busy_sync),
      .bus_reset_o     (),
      .bus_reset_sync_o(bus_reset_sync),
      .req_clean_o     (req_clean)
  );

  // A request that presetn_i cut may still have reached the bus side, whose
  // busy line then rises up to two clk_i cycles after the reset fell. The
  // crossing stays closed until the status lines hold a sample taken at the
  // fourth edge after the release, which comes later than that as long as
  // pclk_i is no faster than clk_i.
  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      refill_q <= '0;
    end else if (!refilled) begin
      refill_q <= refill_q + 1'b1;
    end
  end

  assign refilled = (refill_q == RefillW'(RefillEdges));
  assign crossing_free = refilled & ~cross_req_q & ~ack_sync & ~drop_sync & ~busy_sync;

  // apb transfer
  always_comb begin
    apb_state_d = apb_state_q;
    cross_req_d = cross_req_q;
    hold_load = 1'b0;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;

    unique case (apb_state_q)
      ApbIdle: begin
        if (psel_i) begin
          if (bus_reset_sync) begin
            pready_d = 1'b1;
            pslverr_d = 1'b1;
            apb_state_d = ApbDone;
          end else if (crossing_free) begin
            hold_load   = 1'b1;
            cross_req_d = 1'b1;
            apb_state_d = ApbWait;
          end
        end
      end

      // The flag ends a waiting transfer only if it was still seen low once
      // the request was older than the flag's synchronizer delay. The reset
      // then surely came after the request and the bus side will refuse it.
      // Any other request may have been raised after a very short reset had
      // already ended, and could be performed, so it waits for the bus
      // side's own answer or drop instead. An acknowledge seen together with
      // a drop wins, since its answer is complete.
      ApbWait: begin
        if (ack_sync) begin
          cross_req_d = 1'b0;
          pready_d = 1'b1;
          pslverr_d = bus_answer.err;
          prdata_d = bus_answer.err ? '0 : bus_answer.rdata;
          apb_state_d = ApbDone;
        end else if (drop_sync || (bus_reset_sync && req_clean)) begin
          cross_req_d = 1'b0;
          pready_d = 1'b1;
          pslverr_d = 1'b1;
          apb_state_d = ApbDone;
        end
      end

      ApbDone: begin
        apb_state_d = ApbIdle;
      end

      default: begin
        apb_state_d = ApbIdle;
      end
    endcase
  end

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      apb_state_q <= ApbIdle;
      cross_req_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      cross_req_q <= cross_req_d;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
    end
  end

  // Not reset: an apb reset alone may come while the bus side is still
  // issuing these fields to the register file.
  always_ff @(posedge pclk_i) begin
    if (hold_load) begin
      hold_req_q.write <= pwrite_i;
      hold_req_q.addr  <= paddr_i;
      hold_req_q.wdata <= pwrite_i ? pwdata_i : '0;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // bus side
  cpn_cross_responder #(
      .SyncStages(SyncStages)
  ) u_responder (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cross_req_i   (cross_req_q),
      .cross_fields_i(hold_req_q),
      .ack_o         (bus_ack),
      .drop_o        (bus_drop),
      .busy_o        (bus_busy),
      .answer_o      (bus_answer),
      .req_o         (req_o),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .rsp_i         (rsp_i),
      .rsp_valid_i   (rsp_valid_i)
  );

  // apb checks
`ifndef SYNTHESIS
  // A reset pulse between two pclk edges clears the request without any
  // sampled reset, so the checks of request edges skip the edge after one.
  logic preset_recent_q;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      preset_recent_q <= 1'b1;
    end else begin
      preset_recent_q <= 1'b0;
    end
  end
`endif

  `CPN_ASSERT(ApbReadyInAccess, pready_o |-> psel_i && penable_i, pclk_i, presetn_i)
  `CPN_ASSERT(ApbReadyOneCycle, pready_o |=> !pready_o, pclk_i, presetn_i)
  `CPN_ASSERT(ApbReqRiseWhenFree, $rose(cross_req_q) |-> $past
                                  (!ack_sync && !drop_sync && !busy_sync), pclk_i, presetn_i)
  `CPN_ASSERT(ApbReqFallOnAnswer, $fell(cross_req_q) && !preset_recent_q |-> $past
                                  (ack_sync || drop_sync || (bus_reset_sync && req_clean)), pclk_i,
              presetn_i)
  `CPN_ASSERT(ApbHoldStable, cross_req_q && $past(cross_req_q) |-> $stable(hold_req_q), pclk_i,
              presetn_i)

  `CPN_ASSERT_KNOWN(ApbReadyKnown, pready_o, pclk_i, presetn_i)

endmodule
