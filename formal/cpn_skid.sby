[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cpn_skid.sv cpn_skid_formal.sv --top cpn_skid_formal -G DataW=2
prep -top cpn_skid_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/common/cpn_skid.sv
cpn_skid_formal.sv
