#!/bin/sh
# Proves mutant M019 equivalent to the register arbiter, and checks that the
# same setup finds a difference in an arbiter that gives the TAP port a tie.
# Run from the repository root: sh dv/mutants/eqy/M019/run.sh
set -u
out=build/mutants-eqy/M019
here=dv/mutants/eqy/M019
arb=rtl/regs/cpn_reg_arb.sv
mkdir -p $out/m019 $out/tie_flip

# one changed line in each copy, or no proof
change() {
  sed "$1" $arb > $2/cpn_reg_arb.sv
  lines=$(diff $arb $2/cpn_reg_arb.sv | grep -c '^>')
  if [ "$lines" -ne 1 ]; then
    echo "$2: expected one changed line, found $lines" >&2
    exit 1
  fi
}
change 's/tap_waiting_q <= tap_ok & ~take_tap;/tap_waiting_q <= tap_ok \& take_tap;/' $out/m019
change 's/assign take_tap = tap_ok & (~apb_ok | (tap_waiting_q & ~apb_waiting_q));/assign take_tap = tap_ok \& (~apb_ok | ~apb_waiting_q);/' $out/tie_flip

eqy -f -d $out/m019/eqy $here/m019.eqy > $out/m019.log 2>&1
m019=$?
eqy -f -d $out/tie_flip/eqy $here/tie_flip.eqy > $out/tie_flip.log 2>&1
flip=$?

status=0
if [ $m019 -eq 0 ] && grep -q 'Successfully proved designs equivalent' $out/m019.log; then
  echo "M019: proved equivalent"
else
  echo "M019: not proved (eqy exit $m019, see $out/m019.log)"
  status=1
fi
if [ $flip -ne 0 ] && grep -q 'Failed to prove equivalence' $out/tie_flip.log; then
  echo "tie flip: difference found, as it must be"
else
  echo "tie flip: no difference found (eqy exit $flip, see $out/tie_flip.log)"
  status=1
fi
exit $status
