#!/usr/bin/env bash
# =============================================================================
# run_top.sh : runs the top-level tests, one result line each
# =============================================================================
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
list=${TB_LIST:-dv/tests/top_tests.txt}
build_dir=${TB_BUILD_DIR:-build}
out=${TB_OUT:-$build_dir/tb_run}
# TB_CASES runs case folders written elsewhere (<dir>/<build>/<case>) as they are
cases=${TB_CASES:-$build_dir/model/cases}
jobs=${TB_JOBS:-$(nproc)}
limit=${TB_TIMEOUT:-240}
filter=${TB_ONLY:-}
# TB_STEP=cases makes the model cases only, TB_STEP=runs runs the cases made before
step=${TB_STEP:-all}
# processor seconds of each test in an earlier run, to start the longest first
times=${TB_TIMES:-dv/tb/top_times.txt}
mkdir -p "$out" "$cases"

# -----------------------------------------------------------------------------
# Wait-state bounds from the specification, where it gives them
# -----------------------------------------------------------------------------
# the columns are cut at the table ruler, because a name may fill its column
bound_table=$(awk '
  /Wait-state bounds/ { on = 1; next }
  on && /^12\./ { on = 0 }
  on && !split_at && match($0, /^ *=+ /) { split_at = RLENGTH; indent = index($0, "=") }
  on && split_at && /^   [a-zA-Z]/ {
    access = substr($0, indent, split_at - indent)
    value = substr($0, split_at + 1)
    sub(/ +$/, "", access)
    sub(/^ +/, "", value)
    sub(/ +$/, "", value)
    print access "|" value
  }
' doc/interface.rst)

bounds_for() {
  local channels
  channels=$(sed -n 's/.*NUM_CHANNELS *= *\([0-9]*\).*/\1/p' "rtl/cfg/wb_cfg_$1.sv")
  while IFS='|' read -r access value; do
    local name
    case "$access" in
      "global register read")  name=global_read ;;
      "global register write") name=global_write ;;
      "ready register read")   name=ready_read ;;
      "ready register write")  name=ready_write ;;
      "record word read")      name=record ;;
      "row word read")         name=row_read ;;
      "row word write")        name=row_write ;;
      "code RAM word")         name=code_ram ;;
      "CMD ENABLE")            name=cmd_enable ;;
      "COMMIT")                name=commit ;;
      "STATUS read")           name=status_read ;;
      "CMD DISABLE")           name=cmd_disable ;;
      "measurement register read")  name=meas_read ;;
      "measurement register write") name=meas_write ;;
      "MEAS_CMD ARM")          name=meas_arm ;;
      "MEAS_STATUS read")      name=meas_status ;;
      "MEAS_REC word read")    name=meas_record ;;
      "acquisition register read")  name=acq_read ;;
      "acquisition register write") name=acq_write ;;
      *) continue ;;
    esac
    value=${value//NUM_CHANNELS/$channels}
    if [[ "$value" =~ ^[0-9+\ ]+$ ]]; then
      printf ' +ws_%s=%d' "$name" $((value))
    fi
  done <<< "$bound_table"
}

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
names=()
declare -A build case test args compare
while read -r name b c t rest; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$filter" && ! "$name" =~ $filter ]] && continue
  names+=("$name")
  build[$name]=$b
  case[$name]=$c
  test[$name]=$t
  compare[$name]=""
  args[$name]=""
  for word in $rest; do
    if [[ "$word" == compare=* ]]; then compare[$name]=${word#compare=}
    else args[$name]+=" $word"; fi
  done
done < "$list"

# -----------------------------------------------------------------------------
# Model cases, once per case and build
# -----------------------------------------------------------------------------
make_case() {
  local b=$1 c=$2
  rm -rf "${cases:?}/$b/$c"
  mkdir -p "$cases/$b"
  if ! PYTHONPATH=dv/model timeout 300 python3 -m wbmodel.gen "$c" --build "$b" \
      --out "$cases/$b" > "$cases/$b/$c.log" 2>&1; then
    # A case that the model left half written must not run.
    rm -rf "${cases:?}/$b/$c"
    echo "model case $b/$c failed, see $cases/$b/$c.log" >&2
  fi
}
export -f make_case
export cases

declare -A made
if [[ "$step" != runs && -z "${TB_CASES:-}" ]]; then
  for name in "${names[@]}"; do
    c=${case[$name]}
    b=${build[$name]}
    [[ "$c" == "-" || -n "${made[$b/$c]:-}" ]] && continue
    made[$b/$c]=1
    printf '%s\0%s\0' "$b" "$c"
  done | xargs -0 -n 2 -P "$jobs" bash -c 'make_case "$@"' _
fi
[[ "$step" == cases ]] && exit 0

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
run_one() {
  local name=$1 b=$2 c=$3 t=$4 a=$5
  local dir=$out/$name
  local seed
  rm -rf "$dir"
  mkdir -p "$dir"
  seed=$(( $(printf '%s' "$name" | cksum | cut -d' ' -f1) % 100000 + 1 ))
  local binary=${TB_BINARY:-$build_dir/tb_$b/obj/Vtb_top}
  local start=$SECONDS
  if [[ ! -x "$binary" ]]; then
    echo "FAIL no testbench build for $b" > "$dir/result"
    return
  fi
  if [[ "$c" != "-" && ! -f "$cases/$b/$c/host.txt" ]]; then
    echo "FAIL model case $c missing" > "$dir/result"
    return
  fi
  # The limit is processor time, so a loaded machine does not fail a case.
  # A wall-clock limit of six times that still catches a hung process.
  # The wall and processor seconds of the run go to the case's time file.
  local TIMEFORMAT='%R %U %S'
  # shellcheck disable=SC2086
  { time { ( ulimit -t "$limit"
    exec timeout "$((limit * 6))" "$binary" +test="$t" +case="$cases/$b/$c" +run_dir="$dir" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+error+limit+1000 \
      $(bounds_for "$b") $a ) > "$dir/log" 2>&1; }; } 2> "$dir/time"
  local code=$?
  local took=$((SECONDS - start))
  if [[ $code -eq 124 ]]; then
    echo "FAIL timeout after $((limit * 6)) s" > "$dir/result"
  elif [[ $code -eq 152 || $code -eq 137 ]]; then
    echo "FAIL processor time limit of ${limit} s" > "$dir/result"
  elif grep -q "^TB RESULT: PASS" "$dir/log" && [[ $code -eq 0 ]] \
      && ! grep -q "%Error" "$dir/log"; then
    echo "PASS ${took} s" > "$dir/result"
  else
    echo "FAIL $(grep -m1 -E 'TB ERROR|%Error|TB RESULT' "$dir/log" | cut -c1-150) (${took} s)" \
      > "$dir/result"
  fi
}
export -f run_one bounds_for
export build_dir out cases limit bound_table TB_BINARY

# Longest first, so that no long case runs alone at the end. A case without
# an earlier time is taken as long.
declare -A weight
if [[ -f "$times" ]]; then
  while read -r name seconds _; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    weight[$name]=$seconds
  done < "$times"
fi
order=$(for name in "${names[@]}"; do
  printf '%s %s\n' "${weight[$name]:-1000000}" "$name"
done | sort -k1,1gr -s | cut -d' ' -f2)

for name in $order; do
  printf '%s\0%s\0%s\0%s\0%s\0' "$name" "${build[$name]}" "${case[$name]}" \
    "${test[$name]}" "${args[$name]}"
done | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$@"' _

# -----------------------------------------------------------------------------
# Records of a one-channel run against the same channel of the full run
# -----------------------------------------------------------------------------
for name in "${names[@]}"; do
  ref=${compare[$name]}
  [[ -z "$ref" ]] && continue
  grep -q '^PASS' "$out/$name/result" 2>/dev/null || continue
  channel=$(sed -n 's/.*+only_channel=\([0-9]*\).*/\1/p' <<< "${args[$name]}")
  if [[ ! -f "$out/$ref/records.txt" ]]; then
    echo "FAIL reference run $ref has no records" > "$out/$name/result"
  elif ! diff -q <(grep -E "^[TD] $channel " "$out/$ref/records.txt") \
      <(grep -E "^[TD] $channel " "$out/$name/records.txt") > /dev/null; then
    echo "FAIL channel $channel records differ from $ref" > "$out/$name/result"
  elif [[ ! -s "$out/$name/records.txt" ]]; then
    echo "FAIL no records to compare" > "$out/$name/result"
  fi
done

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
passed=0
failed=0
for name in "${names[@]}"; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL no result")
  printf '%s %-22s %s\n' "${result%% *}" "$name" "${result#* }"
  if [[ "$result" == PASS* ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done
echo "$passed passed, $failed failed"
