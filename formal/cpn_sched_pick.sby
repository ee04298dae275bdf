[tasks]
tiles2
tiles3
tiles4

[options]
mode prove

[engines]
abc pdr

[script]
tiles2: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sync.sv cpn_sched_pick.sv cpn_sched_pick_formal.sv --top cpn_sched_pick_formal -G NumTiles=2
tiles3: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sync.sv cpn_sched_pick.sv cpn_sched_pick_formal.sv --top cpn_sched_pick_formal -G NumTiles=3
tiles4: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sched_pkg.sv cpn_sync.sv cpn_sched_pick.sv cpn_sched_pick_formal.sv --top cpn_sched_pick_formal -G NumTiles=4
prep -top cpn_sched_pick_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/sched/cpn_sched_pkg.sv
../rtl/common/cpn_sync.sv
../rtl/sched/cpn_sched_pick.sv
cpn_sched_pick_formal.sv
