interface sched_if #(
  parameter int unsigned NumTiles = 4,
  parameter int unsigned AxiDataW = 64
) ();

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // register port
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic busy;
  logic [NumTiles-1:0] tile_idle = '0;

  // flash port
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready = 1'b0;
  logic [AxiDataW-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;

  // streams
  logic [31:0] out_data;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [31:0] in_data = '0;
  logic in_valid = 1'b0;
  logic in_ready;

  // network register port
  logic m_psel;
  logic m_penable;
  logic m_pwrite;
  logic [15:0] m_paddr;
  logic [31:0] m_pwdata;
  logic [31:0] m_prdata = '0;
  logic m_pready = 1'b0;
  logic m_pslverr = 1'b0;

endinterface
