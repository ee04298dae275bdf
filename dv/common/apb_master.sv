// The master is reset with the apb port: a presetn_i pulse that falls between
// two pclk_i edges removes the transfer from the bus at once, and the
// transfer returns as cut.
interface apb_master #(
    parameter int unsigned WaitLimit = 64
) (
    input logic        pclk_i,
    input logic        presetn_i,
    input logic [31:0] prdata_i,
    input logic        pready_i,
    input logic        pslverr_i,
    // waits while this is high do not count against the limit
    input logic        hold_i
);

  import apb_master_pkg::*;

  logic        sel;
  logic        enable;
  logic        write;
  logic [12:0] addr;
  logic [31:0] wdata;

  // to the port
  logic        psel;
  logic        penable;
  logic        live;

  int unsigned preset_falls = 0;
  int unsigned access_preset_falls = 0;
  bit          busy = 1'b0;

  initial begin
    sel = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
  end

  always @(negedge presetn_i) preset_falls++;

  assign live    = preset_falls == access_preset_falls;
  assign psel    = sel && live;
  assign penable = enable && live;

  // The bus is released half a cycle after a transfer unless the next one has
  // started, so sel and enable never take two writes in one time step.
  always @(negedge pclk_i) begin
    if (!busy) begin
      sel <= 1'b0;
      enable <= 1'b0;
    end
  end

  // next transfer, for the process that drives its setup phase
  bit          next_write;
  logic [12:0] next_addr;
  logic [31:0] next_wdata;
  event        setup_start;

  // The setup phase is written by a process of the interface, not by the
  // caller. Verilator commits a nonblocking write from a process that a wait
  // on a class member woke (a request server) only at the next pclk_i edge,
  // after the design has sampled psel, so the design would miss the setup
  // phase.
  always @(setup_start) begin
    sel <= 1'b1;
    enable <= 1'b0;
    write <= next_write;
    addr <= next_addr;
    wdata <= next_write ? next_wdata : 32'hDEAD_BEEF;
  end

  // every access phase follows a setup phase
  assert property (@(posedge pclk_i) disable iff (!presetn_i) psel && penable |-> $past(psel))
  else $error("apb master: access phase without a setup phase at the edge before");

  // starts the setup phase at once, so the caller picks the pclk_i edge
  task automatic access_now(input bit write_value, input logic [12:0] addr_value,
                            input logic [31:0] wdata_value, output apb_result_t result);
    int unsigned budget;
    result.rdata = '0;
    result.error = 1'b0;
    result.waits = 0;
    result.cut = 0;
    result.hung = 0;
    result.start = $realtime;
    result.setup_end = 0;
    result.finish = 0;
    access_preset_falls = preset_falls;
    busy = 1'b1;
    next_write = write_value;
    next_addr = addr_value;
    next_wdata = wdata_value;
    -> setup_start;
    budget = WaitLimit;

    @(posedge pclk_i);
    result.setup_end = $realtime;
    if (!live || !presetn_i) begin
      result.cut = 1;
    end else begin
      enable <= 1'b1;
      forever begin
        @(posedge pclk_i);
        if (!live || !presetn_i) begin
          result.cut = 1;
          break;
        end
        if (pready_i) begin
          result.rdata = prdata_i;
          result.error = pslverr_i;
          break;
        end
        result.waits++;
        if (hold_i) budget++;
        if (result.waits > budget) begin
          result.hung = 1;
          break;
        end
      end
    end
    result.finish = $realtime;
    busy = 1'b0;
  endtask

  task automatic access(input bit write_value, input logic [12:0] addr_value,
                        input logic [31:0] wdata_value, output apb_result_t result);
    @(posedge pclk_i);
    access_now(write_value, addr_value, wdata_value, result);
  endtask

endinterface
