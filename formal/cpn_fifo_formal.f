+incdir+rtl/include
rtl/common/cpn_fifo.sv
formal/cpn_fifo_formal.sv
formal/cpn_fifo_formal_tb.sv
