package apb_master_pkg;

  typedef struct {
    logic [31:0] rdata;
    logic error;
    int unsigned waits;
    bit cut;
    bit hung;
    realtime start;
    realtime setup_end;
    realtime finish;
  } apb_result_t;

endpackage
