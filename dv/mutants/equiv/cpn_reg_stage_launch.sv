// The staging registers drive the launch unit as cpn_top connects cpn_regs to
// cpn_launch, on one clock and the bus reset. In the design the staged values
// and the append flag reach the launch unit alone, so they are no ports here.
// The outcome pulses stay ports, because cpn_regs also reads the done and
// refused pulses for its sticky refusal flag.
module cpn_reg_stage_launch
  import cpn_pkg::*;
  import cpn_reg_pkg::*;
#(
    parameter int unsigned NumCores = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_sel_e               sel_i,
    input  logic     [NodeIdW-1:0] index_i,
    input  logic                   write_i,
    input  logic     [  WordW-1:0] wdata_i,
    output logic     [  WordW-1:0] rdata_o,
    output logic                   outstanding_o,

    output logic done_o,
    output logic accepted_o,
    output logic refused_o,
    output logic rejected_o,

    input  logic  between_i,
    input  logic  drained_i,
    output logic  hold_o,
    output beat_t insert_o,
    output logic  insert_valid_o,
    input  logic  insert_ready_i,

    input beat_t beat_i,
    input logic  beat_valid_i,
    input logic  beat_ready_i
);

  logic                        launch;
  logic                        launch_append;
  logic        [   EpochW-1:0] launch_epoch;
  logic        [FrameLenW-1:0] launch_frame_len;
  cfg_record_t [ NumCores-1:0] launch_records;

  cpn_reg_stage #(
      .NumCores(NumCores)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sel_i        (sel_i),
      .index_i      (index_i),
      .write_i      (write_i),
      .wdata_i      (wdata_i),
      .rdata_o      (rdata_o),
      .outstanding_o(outstanding_o),
      .launch_o     (launch),
      .append_o     (launch_append),
      .epoch_o      (launch_epoch),
      .frame_len_o  (launch_frame_len),
      .records_o    (launch_records),
      .done_i       (done_o),
      .accepted_i   (accepted_o),
      .refused_i    (refused_o),
      .rejected_i   (rejected_o)
  );

  cpn_launch #(
      .NumCores(NumCores)
  ) u_launch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .launch_i      (launch),
      .append_i      (launch_append),
      .epoch_i       (launch_epoch),
      .frame_len_i   (launch_frame_len),
      .records_i     (launch_records),
      .done_o        (done_o),
      .accepted_o    (accepted_o),
      .refused_o     (refused_o),
      .rejected_o    (rejected_o),
      .between_i     (between_i),
      .drained_i     (drained_i),
      .hold_o        (hold_o),
      .insert_o      (insert_o),
      .insert_valid_o(insert_valid_o),
      .insert_ready_i(insert_ready_i),
      .beat_i        (beat_i),
      .beat_valid_i  (beat_valid_i),
      .beat_ready_i  (beat_ready_i)
  );

endmodule
