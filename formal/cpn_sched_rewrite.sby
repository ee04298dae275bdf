[tasks]
stall
flow
reach
epoch
epoch_reach

[options]
stall: mode bmc
flow: mode bmc
stall: depth 12
flow: depth 15
reach: mode cover
reach: depth 15
epoch: mode bmc
epoch: depth 21
epoch_reach: mode cover
epoch_reach: depth 21

[engines]
stall: abc bmc3
flow: abc bmc3
reach: smtbmc yices
epoch: abc bmc3
epoch_reach: smtbmc yices

[script]
stall: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_skid.sv cpn_crc32.sv cpn_sched_rewrite.sv cpn_sched_rewrite_formal_framer.sv cpn_sched_rewrite_formal.sv --top cpn_sched_rewrite_formal
flow: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_skid.sv cpn_crc32.sv cpn_sched_rewrite.sv cpn_sched_rewrite_formal_framer.sv cpn_sched_rewrite_formal.sv --top cpn_sched_rewrite_formal -G FullFlow=1
reach: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_skid.sv cpn_crc32.sv cpn_sched_rewrite.sv cpn_sched_rewrite_formal_framer.sv cpn_sched_rewrite_formal.sv --top cpn_sched_rewrite_formal -G FullFlow=1
epoch: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_skid.sv cpn_crc32.sv cpn_sched_rewrite.sv cpn_sched_rewrite_formal_framer.sv cpn_sched_rewrite_formal.sv --top cpn_sched_rewrite_formal -G FullFlow=1 -G SecondRun=1
epoch_reach: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_skid.sv cpn_crc32.sv cpn_sched_rewrite.sv cpn_sched_rewrite_formal_framer.sv cpn_sched_rewrite_formal.sv --top cpn_sched_rewrite_formal -G FullFlow=1 -G SecondRun=1
# the unit's own immediate checks run in simulation, not here
chformal -assert -remove a:src=cpn_sched_rewrite.sv:*
prep -top cpn_sched_rewrite_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/sched/cpn_sched_pkg.sv
../rtl/common/cpn_skid.sv
../rtl/bus/cpn_crc32.sv
../rtl/sched/cpn_sched_rewrite.sv
cpn_sched_rewrite_formal_framer.sv
cpn_sched_rewrite_formal.sv
