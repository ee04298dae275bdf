[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 20

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_node_pkg.sv cpn_node_extract.sv cpn_node_extract_formal.sv --top cpn_node_extract_formal
prep -top cpn_node_extract_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/node/cpn_node_pkg.sv
../rtl/node/cpn_node_extract.sv
cpn_node_extract_formal.sv
