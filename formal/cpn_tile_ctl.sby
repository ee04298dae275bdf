[tasks]
rules
progress
answer
answer_toggle

[options]
rules: mode prove
progress: mode prove
answer: mode prove
answer_toggle: mode bmc
answer_toggle: depth 72

[engines]
rules: abc pdr
progress: abc pdr
answer: abc pdr
answer_toggle: abc bmc3

[script]
rules: read_slang -D SYNTHESIS -D FORMAL -D RULES -I . cpn_pkg.sv cpn_sync.sv cpn_rst_sync.sv cpn_handshake.sv cpn_tile_ctl.sv cpn_seq.sv cpn_tile_ctl_formal.sv --top cpn_tile_ctl_formal
progress: read_slang -D SYNTHESIS -D FORMAL -I . cpn_pkg.sv cpn_sync.sv cpn_rst_sync.sv cpn_handshake.sv cpn_tile_ctl.sv cpn_seq.sv cpn_tile_ctl_formal.sv --top cpn_tile_ctl_formal
answer: read_slang -D SYNTHESIS -D FORMAL -D ANSWER -G MaxTimeout=2 -I . cpn_pkg.sv cpn_sync.sv cpn_rst_sync.sv cpn_handshake.sv cpn_tile_ctl.sv cpn_seq.sv cpn_tile_ctl_formal.sv --top cpn_tile_ctl_formal
answer_toggle: read_slang -D SYNTHESIS -D FORMAL -D ANSWER -D TOGGLE -G MaxTimeout=2 -I . cpn_pkg.sv cpn_sync.sv cpn_rst_sync.sv cpn_handshake.sv cpn_tile_ctl.sv cpn_seq.sv cpn_tile_ctl_formal.sv --top cpn_tile_ctl_formal
prep -top cpn_tile_ctl_formal

[files]
../rtl/include/cpn_assert.svh
../rtl/pkg/cpn_pkg.sv
../rtl/common/cpn_sync.sv
../rtl/common/cpn_rst_sync.sv
../rtl/tile/cpn_handshake.sv
../rtl/tile/cpn_tile_ctl.sv
../rtl/core/cpn_seq.sv
cpn_tile_ctl_formal.sv
