+incdir+rtl/include
+incdir+dv/seq
--timescale 1ns/1ps

rtl/pkg/cpn_pkg.sv
rtl/core/cpn_ring_table_pkg.sv

rtl/common/cpn_fifo.sv

rtl/core/cpn_phase_shifter.sv
rtl/core/cpn_decomp.sv
rtl/core/cpn_compactor.sv
rtl/core/cpn_seq.sv

dv/common/cpn_prng_pkg.sv
dv/model/cpn_model_pkg.sv
dv/seq/seq_tb_pkg.sv
dv/seq/tb_seq.sv
