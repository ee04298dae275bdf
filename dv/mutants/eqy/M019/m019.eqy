# Equivalence of the register arbiter with mutant M019 (must pass).
# Run from the repository root by dv/mutants/eqy/M019/run.sh, which writes the
# changed copy of the arbiter that the gate reads.

[gold]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/cpn_pkg.sv rtl/regs/cpn_reg_pkg.sv rtl/regs/cpn_reg_arb.sv --top cpn_reg_arb
prep -top cpn_reg_arb
async2sync

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/cpn_pkg.sv rtl/regs/cpn_reg_pkg.sv build/mutants-eqy/M019/m019/cpn_reg_arb.sv --top cpn_reg_arb
prep -top cpn_reg_arb
async2sync

# The waiting and busy flags and the choice between the ports are left
# unmatched, so each output is proved over the whole arbiter state.
[match *]
gold-nomatch tap_waiting_q
gold-nomatch apb_waiting_q
gold-nomatch apb_busy_q
gold-nomatch tap_busy_q
gold-nomatch running_q
gold-nomatch take_tap
gold-nomatch take_apb
gold-nomatch tap_ok
gold-nomatch apb_ok
gate-nomatch tap_waiting_q
gate-nomatch apb_waiting_q
gate-nomatch apb_busy_q
gate-nomatch tap_busy_q
gate-nomatch running_q
gate-nomatch take_tap
gate-nomatch take_apb
gate-nomatch tap_ok
gate-nomatch apb_ok

[strategy pdr]
use sby
depth 20
engine abc pdr
