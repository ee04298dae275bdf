[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_gearbox.sv cpn_gearbox_formal.sv --top cpn_gearbox_formal
prep -top cpn_gearbox_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/bus/cpn_gearbox.sv
cpn_gearbox_formal.sv
