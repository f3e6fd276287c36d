#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : synthesize builds, time and count them
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
builds=("$@")
if [ ${#builds[@]} -eq 0 ]; then
  builds=(large large32 small)
fi

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
for tool in make yosys sta python3; do
  command -v "$tool" > /dev/null || { echo "run_synth: $tool not found" >&2; exit 1; }
done

# The builds run side by side on at most four cores in all.
cores=$(nproc)
if [ "$cores" -gt 4 ]; then
  cores=4
fi
cores=$(( cores / ${#builds[@]} ))
if [ "$cores" -lt 1 ]; then
  cores=1
fi

export TMPDIR=/tmp
export WB_ROOT="$root"
config="$root/syn/config.mk"

source "$root/syn/flow.sh"

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
pids=()
for build in "${builds[@]}"; do
  work="$root/build/syn_$build"
  rm -rf "$work"
  mkdir -p "$work"

  files=$(bash "$root/syn/list_files.sh" "$root/rtl/$build.f" | tr '\n' ' ')

  echo "== synth $build"
  WB_BUILD="$build" WB_VERILOG_FILES="$files" flow "$work" "$config" synth \
    > "$work/flow.log" 2>&1 &
  pids+=($!)
done

status=0
for index in "${!builds[@]}"; do
  if ! wait "${pids[$index]}"; then
    tail -n 30 "$root/build/syn_${builds[$index]}/flow.log" >&2
    echo "run_synth: synthesis of ${builds[$index]} failed" >&2
    status=1
  fi
done
[ "$status" -eq 0 ] || exit 1

# -----------------------------------------------------------------------------
# Timing at the slow corner
# -----------------------------------------------------------------------------
for build in "${builds[@]}"; do
  work="$root/build/syn_$build"
  results="$work/results/asap7/wb_gnss_$build/base"
  for file in "$results/1_2_yosys.v" "$work/reports/asap7/wb_gnss_$build/base/synth_stat.txt"; do
    [ -s "$file" ] || { echo "run_synth: $file missing" >&2; exit 1; }
  done

  libs=$(WB_BUILD="$build" flow "$work" "$config" -s print-WC_LIB_FILES \
    | sed -n 's/^WC_LIB_FILES: //p')
  [ -n "$libs" ] || { echo "run_synth: no WC libraries from the flow" >&2; exit 1; }

  echo "== sta $build"
  WB_NETLIST="$results/1_2_yosys.v" WB_SDC="$root/syn/constraint.sdc" WB_LIBS="$libs" \
    WB_OUT="$work/sta" sta -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1 \
    || { tail -n 20 "$work/sta.log" >&2; echo "run_synth: sta of $build failed" >&2; exit 1; }
done

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
WB_LIBS="$libs" python3 "$root/syn/report.py" "${builds[@]/#/$root/build/syn_}" \
  | tee "$root/build/syn_report.txt"
