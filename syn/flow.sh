# =============================================================================
# flow.sh : one make call into the OpenROAD flow
# =============================================================================
# Sourced by run_synth.sh and run_pnr.sh, which set cores and FLOW_HOME.

# flow WORK CONFIG TARGET... runs the flow's targets in the work folder WORK
# with the design configuration CONFIG.
flow() {
  local work=$1
  local config=$2
  shift 2
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
    NUM_CORES="$cores" "$@"
}
