[tasks]
axi32
axi64
order32
order64
reach_axi
reach_order

[options]
axi32: mode prove
axi64: mode prove
order32: mode bmc
order64: mode bmc
axi32: depth 12
axi64: depth 12
order32: depth 13
order64: depth 12
reach_axi: mode cover
reach_axi: depth 20
reach_order: mode cover
reach_order: depth 13

[engines]
axi32: smtbmc yices
axi64: smtbmc yices
order32: abc bmc3
order64: abc bmc3
reach_axi: smtbmc yices
reach_order: smtbmc yices

[script]
axi32: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sched_dma.sv cpn_sched_dma_formal.sv --top cpn_sched_dma_formal -G AxiDataW=32 -G MaxWords=1048575 -G CheckWords=0
axi64: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sched_dma.sv cpn_sched_dma_formal.sv --top cpn_sched_dma_formal -G AxiDataW=64 -G MaxWords=1048575 -G CheckWords=0
order32: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sched_dma.sv cpn_sched_dma_formal.sv --top cpn_sched_dma_formal -G AxiDataW=32 -G MaxWords=24 -G Aborts=0
order64: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sched_dma.sv cpn_sched_dma_formal.sv --top cpn_sched_dma_formal -G AxiDataW=64 -G MaxWords=40 -G Aborts=0
reach_axi: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sched_dma.sv cpn_sched_dma_formal.sv --top cpn_sched_dma_formal -G AxiDataW=32 -G MaxWords=1048575 -G CheckWords=0
reach_order: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sched_dma.sv cpn_sched_dma_formal.sv --top cpn_sched_dma_formal -G AxiDataW=32 -G MaxWords=24 -G Aborts=0
# the unit's own immediate checks run in simulation, not here
chformal -assert -remove a:src=cpn_sched_dma.sv:*
prep -top cpn_sched_dma_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/sched/cpn_sched_pkg.sv
../rtl/sched/cpn_sched_dma.sv
cpn_sched_dma_formal.sv
