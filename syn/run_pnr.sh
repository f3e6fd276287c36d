#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : lay out hardened blocks and report them
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)

# --report reads finished layouts again without running the flow, and
# --check synthesizes blocks and checks their ports without layout
mode=layout
case "${1:-}" in
  --report) mode=report; shift ;;
  --check) mode=check; shift ;;
esac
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
  local build=large
  list=rtl/blocks.f
  case "$1" in
    *_small) build=small list=rtl/blocks_small.f ;;
  esac
  export WB_BUILD=$build
  WB_VERILOG_FILES=$(bash "$root/syn/list_files.sh" "$root/$list" | tr '\n' ' ')
  export WB_VERILOG_FILES
}

# Source files of one block: the file of every module under its top (one
# module per file) and every file that holds no module, such as a package or
# an interface.
block_files() {
  local top modules file
  top=$(sed -n 's/^export DESIGN_NAME *= *//p' "$root/syn/blocks/$1/config.mk")
  [ -n "$top" ] || { echo "run_pnr: no DESIGN_NAME for $1" >&2; return 1; }
  modules=$(cd "$root" && yosys -p "read_slang -D SYNTHESIS -f $list syn/wb_macros_bb.sv --top $top \
    --keep-hierarchy; ls" | sed -n '/^[0-9]* modules:$/,/^$/s/^  \([^$]*\).*/\1/p' | sort -u)
  [ -n "$modules" ] || { echo "run_pnr: no modules under $top" >&2; return 1; }
  for file in $(bash syn/list_files.sh "$list" | sed "s|^$root/||"); do
    if grep -qx "$(basename "$file" .sv)" <<< "$modules" || ! grep -q '^module ' "$root/$file"; then
      echo "$file"
    fi
  done
}

# Hashes of the files a block is built from, in file list order, relative to
# the checkout: the sources, the settings, the constraints and the budgets.
sources() {
  local files
  files=$(cd "$root" && block_files "$1") || return 1
  (
    cd "$root"
    sha256sum $files \
      syn/config.mk syn/blocks/block.mk syn/blocks/block.sdc syn/blocks/cts_ports.tcl \
      syn/blocks/block_ports.tcl syn/blocks/"$1"/*
  )
}

budget() {
  (cd "$root" && sha256sum syn/blocks/block_ports.tcl)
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

  sources "$block" > "$work/sources.sha256"
  echo "== pnr $block on $cores cores ($(date -u +%H:%M) UTC)"
  if ! flow "$work" "$config" finish generate_abstract > "$work/flow.log" 2>&1; then
    tail -n 30 "$work/flow.log" >&2
    echo "run_pnr: layout of $block failed" >&2
    return 1
  fi
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# report MODE compares each block's sources with the checkout as it is now
# and writes build/MODE_report.txt.
report() {
  local mode=$1 block options=()
  [ "$mode" = check ] && options=(--check)
  for block in "${blocks[@]}"; do
    block_env "$block"
    sources "$block" > "$root/build/${mode}_$block/checkout.sha256"
  done
  python3 "$root/syn/pnr_report.py" "${options[@]}" "${blocks[@]/#/$root/build/${mode}_}" \
    | tee "$root/build/${mode}_report.txt"
}

# -----------------------------------------------------------------------------
# Port check, synthesis only
# -----------------------------------------------------------------------------
check_block() {
  local block=$1
  local config="$root/syn/blocks/$block/config.mk"
  local work="$root/build/check_$block"
  block_env "$block"
  rm -rf "$work"
  mkdir -p "$work"

  sources "$block" > "$work/sources.sha256"
  echo "== check $block ($(date -u +%H:%M) UTC)"
  if ! flow "$work" "$config" synth > "$work/flow.log" 2>&1; then
    tail -n 30 "$work/flow.log" >&2
    echo "run_pnr: synthesis of $block failed" >&2
    return 1
  fi
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# sign_off BLOCK WORK STAGE CORNER... times the netlist of one flow stage
# (1_2_yosys or 6_final) and checks its ports at the first corner.
sign_off() {
  local block=$1 work=$2 stage=$3
  shift 3
  local config="$root/syn/blocks/$block/config.mk"
  local design nickname results corner libs checks=1 spef=()
  block_env "$block"
  [ -d "$work" ] || { echo "run_pnr: $work missing" >&2; return 1; }
  design=$(flow "$work" "$config" -s print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
  nickname=$(flow "$work" "$config" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p')
  results="$work/results/asap7/$nickname/base"
  for file in "$stage.v" "$stage.sdc"; do
    [ -s "$results/$file" ] || { echo "run_pnr: $results/$file missing" >&2; return 1; }
  done
  if [ "$stage" = 6_final ]; then
    [ -s "$results/6_final.spef" ] || { echo "run_pnr: $results/6_final.spef missing" >&2; return 1; }
    spef=(WB_SPEF="$results/6_final.spef" WB_BLOCK_PORTS=1)
  fi

  budget > "$work/budget.sha256"
  for corner in "$@"; do
    libs=$(flow "$work" "$config" -s "print-${corner}_LIB_FILES" \
      | sed -n "s/^${corner}_LIB_FILES: //p")
    [ -n "$libs" ] || { echo "run_pnr: no $corner libraries from the flow" >&2; return 1; }

    echo "== sta $block $corner"
    env "${spef[@]}" WB_PORT_CHECKS=$checks WB_NETLIST="$results/$stage.v" \
      WB_SDC="$results/$stage.sdc" WB_TOP="$design" WB_LIBS="$libs" \
      WB_OUT="$work/sta_$corner" sta -no_splash -exit "$root/syn/sta.tcl" \
      > "$work/sta_$corner.log" 2>&1 \
      || { tail -n 20 "$work/sta_$corner.log" >&2; echo "run_pnr: sta of $block failed" >&2; return 1; }
    checks=0
  done
}

for block in "${blocks[@]}"; do
  [ -f "$root/syn/blocks/$block/config.mk" ] || { echo "run_pnr: no block $block" >&2; exit 1; }
done

if [ "$mode" = check ]; then
  for block in "${blocks[@]}"; do
    check_block "$block" || exit 1
    sign_off "$block" "$root/build/check_$block" 1_2_yosys WC || exit 1
  done
  report check
  exit
fi

# A block over 40,000 cells is routed alone, because its detailed routing
# takes most of the memory. The others run two at a time on two cores each.
if [ "$mode" = layout ]; then
  small=()
  for block in "${blocks[@]}"; do
    case "$block" in
      engine | sched | sched_small | sched_core_small | acq) layout_block "$block" || exit 1 ;;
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

# Setup and hold at WC and at BC
for block in "${blocks[@]}"; do
  sign_off "$block" "$root/build/pnr_$block" 6_final WC BC || exit 1
done

report pnr
