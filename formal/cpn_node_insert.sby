[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 6
reach: mode cover
reach: depth 16

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_node_insert.sv cpn_node_insert_formal.sv --top cpn_node_insert_formal
prep -top cpn_node_insert_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/node/cpn_node_pkg.sv
../rtl/node/cpn_node_insert.sv
cpn_node_insert_formal.sv
