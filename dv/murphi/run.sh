#!/usr/bin/env bash
# =============================================================================
# run.sh : build and check the Murphi state protocol models
# =============================================================================
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build="$root/build/murphi"
budget=${MURPHI_BUDGET:-300}

command -v rumur >/dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }
command -v cpp >/dev/null || { echo "cpp not found (apt package cpp)"; exit 1; }
mkdir -p "$build"

status=0
for model in wb_state_msg wb_state_pipe; do
  # Murphi has no include, so the C preprocessor pastes in the shared helpers.
  # Its traditional mode passes the Murphi text through unchanged.
  cpp -x c -P -undef -nostdinc -traditional-cpp -I "$here" "$here/$model.m" > "$build/$model.m"
  rumur "$build/$model.m" --output "$build/$model.c"
  cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread

  start=$(date +%s)
  rc=0
  timeout "$budget" "$build/$model" >"$build/$model.log" 2>&1 || rc=$?
  took=$(( $(date +%s) - start ))

  # The verifier exits nonzero on an assertion, invariant, liveness or
  # deadlock failure; 124 is the budget running out.
  if [ "$rc" -eq 124 ]; then
    echo "$model: FAIL, over the budget of ${budget} s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$build/$model.log"; then
    echo "$model: FAIL (exit $rc), trace in $build/$model.log"
    grep -m 1 -A 2 "error trace for" "$build/$model.log" || true
    status=1
  else
    explored=$(grep -m 1 'states,' "$build/$model.log" | sed 's/ in .*//' | xargs)
    echo "$model: pass, $explored, ${took} s"
  fi
done
exit "$status"
