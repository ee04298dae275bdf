[tasks]
words
beats
progress
reach
wait

[options]
words: mode bmc
words: depth 15
beats: mode bmc
beats: depth 17
progress: mode bmc
progress: depth 32
reach: mode cover
reach: depth 18
wait: mode cover
wait: depth 32

[engines]
words: smtbmc bitwuzla
beats: smtbmc bitwuzla
progress: abc bmc3
reach: smtbmc yices
wait: smtbmc yices

[script]
words: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_skid.sv cpn_fifo.sv cpn_node_epoch.sv cpn_node_extract.sv cpn_node_insert.sv cpn_node.sv cpn_node_formal.sv --top cpn_node_formal -G CheckBeats=0
beats: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_skid.sv cpn_fifo.sv cpn_node_epoch.sv cpn_node_extract.sv cpn_node_insert.sv cpn_node.sv cpn_node_formal.sv --top cpn_node_formal -G CheckWords=0
progress: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_skid.sv cpn_fifo.sv cpn_node_epoch.sv cpn_node_extract.sv cpn_node_insert.sv cpn_node.sv cpn_node_formal.sv --top cpn_node_formal -G CheckWords=0 -G CheckBeats=0 -G CoreInError=1
reach: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_skid.sv cpn_fifo.sv cpn_node_epoch.sv cpn_node_extract.sv cpn_node_insert.sv cpn_node.sv cpn_node_formal.sv --top cpn_node_formal
wait: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_skid.sv cpn_fifo.sv cpn_node_epoch.sv cpn_node_extract.sv cpn_node_insert.sv cpn_node.sv cpn_node_formal.sv --top cpn_node_formal -G CheckWords=0 -G CheckBeats=0 -G CoreInError=1 -G WaitProbe=6
prep -top cpn_node_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/node/cpn_node_pkg.sv
../rtl/common/cpn_skid.sv
../rtl/common/cpn_fifo.sv
../rtl/node/cpn_node_epoch.sv
../rtl/node/cpn_node_extract.sv
../rtl/node/cpn_node_insert.sv
../rtl/node/cpn_node.sv
cpn_node_formal.sv
