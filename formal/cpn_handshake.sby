[tasks]
rules
timer

[options]
mode prove
timer: depth 4

[engines]
rules: abc pdr
timer: smtbmc yices

[script]
rules: read_slang -D SYNTHESIS -D FORMAL -D RULES -I . cpn_pkg.sv cpn_sync.sv cpn_handshake.sv cpn_handshake_formal.sv --top cpn_handshake_formal
timer: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sync.sv cpn_handshake.sv cpn_handshake_formal.sv --top cpn_handshake_formal
prep -top cpn_handshake_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/common/cpn_sync.sv
../rtl/tile/cpn_handshake.sv
cpn_handshake_formal.sv
