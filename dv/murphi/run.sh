#!/bin/sh
# Checks the protocol models, then checks that each check of the models still
# fires on the variant listed for it in variants.tsv.
# usage: dv/murphi/run.sh [build directory]
# CPN_MODEL_JOBS sets the compiles run at once and the verifier threads (2).

set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
jobs=${CPN_MODEL_JOBS:-2}
tab=$(printf '\t')
failed=0

for tool in rumur cc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL $tool not found"
    exit 1
  fi
done
mkdir -p "$out"

# Translate and compile one model. A safety error is searched on one thread so
# that the first error found is always the same one, and a liveness error needs
# the whole state space anyway.
build() {
  rm -f "$out/$1"
  {
    rumur --quiet --deadlock-detection off --threads "$3" --output "$out/$1.c" "$2" &&
      cc -O2 -mcx16 -o "$out/$1" "$out/$1.c" -lpthread
  } >"$out/$1.build.log" 2>&1
}

threads_for() {
  case $1 in
    '' | liveness*) echo "$jobs" ;;
    *) echo 1 ;;
  esac
}

# errors reported by a failed run, one a line
errors() {
  grep -A2 -E 'error trace for|violated' "$1" | grep -v -E 'error trace for|^--$|^[[:space:]]*$' |
    sed -e 's/^[[:space:]]*//' -e 's/.*liveness property "\([^"]*\)" violated.*/liveness "\1" violated/'
}

explored() {
  grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$1" | tr -s ' \t' ' ' | sed 's/^ //'
}

# build everything, a few at a time
count=0
for model in epoch tile_ctl; do
  build "$model" "$here/$model.m" "$jobs" &
done
wait
while IFS="$tab" read -r model name expected script; do
  case $model in
    '' | '#'*) continue ;;
  esac
  sed -e "$script" "$here/$model.m" >"$out/${model}_$name.m"
  build "${model}_$name" "$out/${model}_$name.m" "$(threads_for "$expected")" &
  count=$((count + 1))
  if [ $count -ge "$jobs" ]; then
    wait
    count=0
  fi
done <"$here/variants.tsv"
wait

# models
for model in epoch tile_ctl; do
  if [ ! -x "$out/$model" ]; then
    echo "FAIL $model: did not build, see $out/$model.build.log"
    failed=1
    continue
  fi
  start=$(date +%s)
  "$out/$model" >"$out/$model.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  if [ $code -eq 0 ] && grep -q 'No error found' "$out/$model.log"; then
    echo "PASS $model: $(explored "$out/$model.log") (wall $seconds s)"
  else
    echo "FAIL $model: $(errors "$out/$model.log" | head -n 1)"
    failed=1
  fi
done

# variants
while IFS="$tab" read -r model name expected script; do
  case $model in
    '' | '#'*) continue ;;
  esac
  target=${model}_$name
  if cmp -s "$out/$target.m" "$here/$model.m"; then
    echo "FAIL variant $name: the edit no longer applies"
    failed=1
    continue
  fi
  if [ ! -x "$out/$target" ]; then
    echo "FAIL variant $name: did not build, see $out/$target.build.log"
    failed=1
    continue
  fi
  "$out/$target" >"$out/$target.log" 2>&1
  code=$?
  if [ $code -eq 1 ] && errors "$out/$target.log" | grep -q -x -F "$expected"; then
    echo "PASS variant $name: $expected"
  else
    message=$(errors "$out/$target.log" | head -n 1)
    echo "FAIL variant $name: expected \"$expected\", got \"${message:-no error}\""
    failed=1
  fi
done <"$here/variants.tsv"

exit $failed
