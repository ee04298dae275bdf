`include "cpn_assert.svh"

// Two-entry skid buffer. Ready toward the source is a register, so no ready
// path crosses a stage boundary.
module cpn_skid #(
  parameter type T = logic
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  T     in_data_i,
  input  logic in_valid_i,
  output logic in_ready_o,

  output T     out_data_o,
  output logic out_valid_o,
  input  logic out_ready_i
);

  T     main_q;
  T     spare_q;
  logic main_valid_q;
  logic spare_valid_q;

  logic push;
  logic pop;

  assign push = in_valid_i & in_ready_o;
  assign pop = out_valid_o & out_ready_i;

  assign in_ready_o = ~spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_q;

  // valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      unique case ({push, pop})
        2'b10: begin
          if (main_valid_q) begin
            spare_valid_q <= 1'b1;
          end
          main_valid_q <= 1'b1;
        end
        2'b01: begin
          main_valid_q <= spare_valid_q;
          spare_valid_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q <= '0;
      spare_q <= '0;
    end else begin
      if (push && (!main_valid_q || (pop && !spare_valid_q))) begin
        main_q <= in_data_i;
      end else if (pop && spare_valid_q) begin
        main_q <= spare_q;
      end
      if (push && main_valid_q && !pop) begin
        spare_q <= in_data_i;
      end
    end
  end

  `CPN_ASSERT(SkidInHold, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i), clk_i, rst_ni)
  `CPN_ASSERT(SkidOutHold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o), clk_i, rst_ni)
  `CPN_ASSERT(SkidSpareImpliesMain, spare_valid_q |-> main_valid_q, clk_i, rst_ni)

endmodule
