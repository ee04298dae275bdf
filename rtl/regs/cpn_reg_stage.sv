`include "cpn_assert.svh"

module cpn_reg_stage
  import cpn_pkg::*;
  import cpn_reg_pkg::*;
#(
    parameter int unsigned NumCores = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // access
    input  reg_sel_e               sel_i,
    input  logic     [NodeIdW-1:0] index_i,
    input  logic                   write_i,
    input  logic     [  WordW-1:0] wdata_i,
    output logic     [  WordW-1:0] rdata_o,
    output logic                   outstanding_o,

    // launch
    output logic                        launch_o,
    output logic                        append_o,
    output logic        [   EpochW-1:0] epoch_o,
    output logic        [FrameLenW-1:0] frame_len_o,
    output cfg_record_t [ NumCores-1:0] records_o,
    input  logic                        done_i,
    input  logic                        accepted_i,
    input  logic                        refused_i,
    input  logic                        rejected_i
);

  logic        [StageEpochW-1:0] epoch_q;
  logic        [  FrameLenW-1:0] frame_len_q;
  cfg_record_t [   NumCores-1:0] records_q;
  logic                          launch_q;
  logic                          append_q;
  logic                          outstanding_q;
  logic                          accepted_q;
  logic                          refused_q;
  logic                          rejected_q;

  // the node and reserved fields of a written record are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_record_t                   written_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          launch_write;

  assign written_record = cfg_record_t'(wdata_i);
  assign launch_write   = write_i && (sel_i == SelLaunch) && wdata_i[LaunchBit];

  // staged values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      frame_len_q <= '0;
      records_q <= '0;
    end else if (write_i) begin
      unique case (sel_i)
        SelStageEpoch: epoch_q <= wdata_i[StageEpochW-1:0];
        SelStageFrame: frame_len_q <= wdata_i[FrameLenW-1:0];
        SelStageRecord: begin
          for (int unsigned n = 0; n < NumCores; n++) begin
            if (index_i == NodeIdW'(n)) begin
              records_q[n].mode <= written_record.mode;
              records_q[n].mask_reload <= written_record.mask_reload;
              records_q[n].offset <= written_record.offset;
              records_q[n].width <= written_record.width;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // launch and its outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
      append_q <= 1'b0;
      outstanding_q <= 1'b0;
      accepted_q <= 1'b0;
      refused_q <= 1'b0;
      rejected_q <= 1'b0;
    end else begin
      launch_q <= launch_write;
      if (launch_write) begin
        append_q <= wdata_i[LaunchAppendBit];
        outstanding_q <= 1'b1;
      end else if (done_i) begin
        outstanding_q <= 1'b0;
        accepted_q <= accepted_i;
        refused_q <= refused_i;
        rejected_q <= rejected_i;
      end
    end
  end

  // read
  always_comb begin
    rdata_o = '0;
    unique case (sel_i)
      SelStageEpoch: rdata_o[StageEpochW-1:0] = epoch_q;
      SelStageFrame: rdata_o[FrameLenW-1:0] = frame_len_q;
      SelLaunchStatus: begin
        rdata_o[LaunchOutstandingBit] = outstanding_q;
        rdata_o[LaunchAcceptedBit] = accepted_q;
        rdata_o[LaunchRefusedBit] = refused_q;
        rdata_o[LaunchRejectedBit] = rejected_q;
      end
      SelStageRecord: begin
        for (int unsigned n = 0; n < NumCores; n++) begin
          rdata_o |= (index_i == NodeIdW'(n)) ? WordW'(records_o[n]) : '0;
        end
      end
      default: rdata_o = '0;
    endcase
  end

  for (genvar n = 0; n < NumCores; n++) begin : g_record
    always_comb begin
      records_o[n] = records_q[n];
      records_o[n].node = NodeIdW'(n);
      records_o[n].reserved = '0;
    end
  end

  assign outstanding_o = outstanding_q;
  assign launch_o = launch_q;
  assign append_o = append_q;
  assign epoch_o = {1'b1, epoch_q};
  assign frame_len_o = frame_len_q;

  `CPN_ASSERT(StageFrozen, outstanding_q && !done_i |=> $stable({epoch_q, frame_len_q, records_q}),
              clk_i, rst_ni)
  `CPN_ASSERT(StageLaunchIdle, launch_write |-> !outstanding_q, clk_i, rst_ni)
  `CPN_ASSERT(StageDoneOutstanding, done_i |-> outstanding_q && !launch_q, clk_i, rst_ni)
  `CPN_ASSERT(StageOneOutcome, done_i |-> $onehot({accepted_i, refused_i, rejected_i}), clk_i,
              rst_ni)
  `CPN_ASSERT(StageRecordIndex, sel_i == SelStageRecord |-> 32'(index_i) < NumCores, clk_i, rst_ni)

endmodule
