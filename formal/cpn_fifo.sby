[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D SYNTHESIS -D FORMAL -I . cpn_fifo.sv cpn_fifo_formal.sv --top cpn_fifo_formal -G Depth=3 -G DataW=2
depth4: read_slang -D SYNTHESIS -D FORMAL -I . cpn_fifo.sv cpn_fifo_formal.sv --top cpn_fifo_formal -G Depth=4 -G DataW=2
prep -top cpn_fifo_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/common/cpn_fifo.sv
cpn_fifo_formal.sv
