interface tb_if;

  import cpn_model_pkg::MaxCores;

  logic                clk;
  logic                pclk;
  logic                rst_n;
  logic                tile_ctl_rst_n;
  logic                presetn;
  logic                trst_n;
  logic                tck;
  logic                tms;
  logic                tdi;
  logic                tdo;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [12:0]         paddr;
  logic [31:0]         pwdata;
  logic [31:0]         prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;
  logic [MaxCores-1:0] scan_en;
  logic [MaxCores-1:0] iso_req;
  logic [MaxCores-1:0] iso_ack;
  logic [MaxCores-1:0] drain_req;
  logic [MaxCores-1:0] occ_req;
  logic [MaxCores-1:0] occ_ack;
  logic [MaxCores-1:0] drain_ack;
  logic [MaxCores-1:0] tile_rst_req;
  logic [MaxCores-1:0] shift;

  // ingress and egress handshakes as the port sees them, with the tester's mark
  logic                in_valid;
  logic                in_ready;
  logic [7:0]          in_mark;
  logic                out_valid;
  logic                out_ready;

endinterface
