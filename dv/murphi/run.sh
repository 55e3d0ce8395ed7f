#!/bin/sh
# =============================================================================
# run.sh : check the duplicate-discard Murphi models
# =============================================================================

# Usage: dv/murphi/run.sh [build folder]. Exits 1 if a model fails to build,
# reports an error, or does not report that it found none.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${1:-$root/build/murphi}
mkdir -p "$out" || exit 1

status=0
for model in dd_msg dd_pipe hsr_dd_msg hsr_dd_pipe; do
  log="$out/$model.log"
  if ! rumur --output "$out/$model.c" "$here/$model.m" > "$log" 2>&1; then
    echo "FAIL $model: rumur could not translate it, see $log"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL $model: the verifier did not compile, see $log"
    status=1
    continue
  fi
  start=$(date +%s)
  "$out/$model" >> "$log" 2>&1
  code=$?
  took=$(( $(date +%s) - start ))
  states=$(grep -E '^[[:space:]]*[0-9]+ states,' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$code" -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "PASS $model: $states ($took s)"
  else
    echo "FAIL $model: exit $code, see $log"
    status=1
  fi
done
exit $status
