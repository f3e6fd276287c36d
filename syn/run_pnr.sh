#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : lay out hardened blocks and report them
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)

# --report reads finished layouts again without running the flow
layout=1
if [ "${1:-}" = "--report" ]; then
  layout=0
  shift
fi
blocks=("$@")
if [ ${#blocks[@]} -eq 0 ]; then
  blocks=(engine sched_small acq_corr acq_lead acq_power acq_seq acq_phase acq_peak acq_mix
    acq_front ingest code_ram dump host loop meas)
fi

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
for tool in make yosys openroad sta python3; do
  command -v "$tool" > /dev/null || { echo "run_pnr: $tool not found" >&2; exit 1; }
done

# One block at a time on four cores keeps the peak near 14 GB.
cores=${NUM_CORES:-4}
export TMPDIR=/tmp
export WB_ROOT="$root"
source "$root/syn/flow.sh"

# A block named *_small is the small build's unit, laid out at the small
# build's size.
block_env() {
  local build=large list=blocks.f
  case "$1" in
    *_small) build=small list=blocks_small.f ;;
  esac
  export WB_BUILD=$build
  WB_VERILOG_FILES=$(bash "$root/syn/list_files.sh" "$root/rtl/$list" | tr '\n' ' ')
  export WB_VERILOG_FILES
}

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
layout_block() {
  local block=$1
  local config="$root/syn/blocks/$block/config.mk"
  local work="$root/build/pnr_$block"
  block_env "$block"
  rm -rf "$work"
  mkdir -p "$work"

  echo "== pnr $block on $cores cores ($(date -u +%H:%M) UTC)"
  if ! flow "$work" "$config" finish generate_abstract > "$work/flow.log" 2>&1; then
    tail -n 30 "$work/flow.log" >&2
    echo "run_pnr: layout of $block failed" >&2
    return 1
  fi
}

for block in "${blocks[@]}"; do
  [ -f "$root/syn/blocks/$block/config.mk" ] || { echo "run_pnr: no block $block" >&2; exit 1; }
done

# A block over 40,000 cells is routed alone, because its detailed routing
# takes most of the memory. The others run two at a time on two cores each.
if [ "$layout" -eq 1 ]; then
  small=()
  for block in "${blocks[@]}"; do
    case "$block" in
      engine | sched | sched_small | acq) layout_block "$block" || exit 1 ;;
      *) small+=("$block") ;;
    esac
  done

  status=0
  for ((first = 0; first < ${#small[@]}; first += 2)); do
    pids=()
    for block in "${small[@]:first:2}"; do
      (cores=$(( cores > 2 ? 2 : cores )); layout_block "$block") &
      pids+=($!)
    done
    for pid in "${pids[@]}"; do
      wait "$pid" || status=1
    done
  done
  [ "$status" -eq 0 ] || exit 1
fi

# -----------------------------------------------------------------------------
# Timing, setup at WC and hold at BC
# -----------------------------------------------------------------------------
for block in "${blocks[@]}"; do
  block_env "$block"
  work="$root/build/pnr_$block"
  config="$root/syn/blocks/$block/config.mk"
  design=$(flow "$work" "$config" -s print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
  results="$work/results/asap7/$design/base"
  for file in 6_final.v 6_final.sdc 6_final.spef; do
    [ -s "$results/$file" ] || { echo "run_pnr: $results/$file missing" >&2; exit 1; }
  done

  for corner in WC BC; do
    libs=$(flow "$work" "$config" -s "print-${corner}_LIB_FILES" \
      | sed -n "s/^${corner}_LIB_FILES: //p")
    [ -n "$libs" ] || { echo "run_pnr: no $corner libraries from the flow" >&2; exit 1; }

    echo "== sta $block $corner"
    WB_BLOCK_PORTS=1 WB_NETLIST="$results/6_final.v" WB_SDC="$results/6_final.sdc" \
      WB_SPEF="$results/6_final.spef" WB_TOP="$design" WB_LIBS="$libs" \
      WB_OUT="$work/sta_$corner" sta -no_splash -exit "$root/syn/sta.tcl" \
      > "$work/sta_$corner.log" 2>&1 \
      || { tail -n 20 "$work/sta_$corner.log" >&2; echo "run_pnr: sta of $block failed" >&2; exit 1; }
  done
done

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
python3 "$root/syn/pnr_report.py" "${blocks[@]/#/$root/build/pnr_}" \
  | tee "$root/build/pnr_report.txt"
