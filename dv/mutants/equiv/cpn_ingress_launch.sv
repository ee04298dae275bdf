// The ingress takes launched beats only from the launch unit, which starts
// every launched packet with its CONFIG header. The two are connected here as
// in cpn_top and every port of either that leaves the pair is compared, so
// nothing is hidden. Only the insertion point becomes internal.
module cpn_ingress_launch
  import cpn_pkg::*;
#(
    parameter int unsigned NumCores = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input width_e width_i,

    input  logic [WordW-1:0] in_data_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,

    output beat_t beat_o,
    output logic  beat_valid_o,
    input  logic  beat_ready_i,

    output logic        synced_o,
    output stream_evt_t evt_o,

    input  logic                        launch_i,
    input  logic                        append_i,
    input  logic        [   EpochW-1:0] epoch_i,
    input  logic        [FrameLenW-1:0] frame_len_i,
    input  cfg_record_t [ NumCores-1:0] records_i,
    output logic                        done_o,
    output logic                        accepted_o,
    output logic                        refused_o,
    output logic                        rejected_o
);

  logic  hold;
  beat_t insert;
  logic  insert_valid;
  logic  insert_ready;
  logic  between;
  logic  drained;

  cpn_ingress #(
      .NumCores(NumCores)
  ) u_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .width_i       (width_i),
      .in_data_i     (in_data_i),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready_o),
      .beat_o        (beat_o),
      .beat_valid_o  (beat_valid_o),
      .beat_ready_i  (beat_ready_i),
      .hold_i        (hold),
      .insert_i      (insert),
      .insert_valid_i(insert_valid),
      .insert_ready_o(insert_ready),
      .between_o     (between),
      .drained_o     (drained),
      .synced_o      (synced_o),
      .evt_o         (evt_o)
  );

  cpn_launch #(
      .NumCores(NumCores)
  ) u_launch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .launch_i      (launch_i),
      .append_i      (append_i),
      .epoch_i       (epoch_i),
      .frame_len_i   (frame_len_i),
      .records_i     (records_i),
      .done_o        (done_o),
      .accepted_o    (accepted_o),
      .refused_o     (refused_o),
      .rejected_o    (rejected_o),
      .between_i     (between),
      .drained_i     (drained),
      .hold_o        (hold),
      .insert_o      (insert),
      .insert_valid_o(insert_valid),
      .insert_ready_i(insert_ready),
      .beat_i        (beat_o),
      .beat_valid_i  (beat_valid_o),
      .beat_ready_i  (beat_ready_i)
  );

endmodule
