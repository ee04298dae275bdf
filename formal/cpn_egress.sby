[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 10
reach: mode cover
reach: depth 16

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_skid.sv cpn_crc32.sv cpn_egress.sv cpn_egress_formal.sv --top cpn_egress_formal
prep -top cpn_egress_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/common/cpn_skid.sv
../rtl/bus/cpn_crc32.sv
../rtl/bus/cpn_egress.sv
cpn_egress_formal.sv
