[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_owner.sv cpn_owner_formal.sv --top cpn_owner_formal
prep -top cpn_owner_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/core/cpn_owner.sv
cpn_owner_formal.sv
