#!/usr/bin/env bash
# Butterfly-DMC implementation flow

set -euo pipefail

SYN_DIR=$(cd "$(dirname "$0")" && pwd)
BUILD_DIR=${BUILD_DIR:-$(pwd)/build/syn}
PNR_UNITS="bfy_sched bfy_axi_port bfy_wdata_path bfy_rdata_path bfy_regs bfy_apb_bridge bfy_lat_mon"

# Yosys's abc hangs under a long TMPDIR.
export TMPDIR=/tmp

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "run_flow: FLOW_HOME does not point to the OpenROAD flow scripts" >&2
  exit 1
fi

mode=${1:-}
shift || true

# run one flow target on one unit
flow() {
  local unit=$1
  shift
  local work="$BUILD_DIR/$unit"
  mkdir -p "$work"
  (cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$SYN_DIR/config.mk" \
    UNIT="$unit" WORK_HOME="$work" "$@")
}

# time one unit at both corners after synthesis or after the final report
time_unit() {
  local unit=$1
  local stage=$2
  local summary="$BUILD_DIR/$unit/reports/asap7/$unit/base/${stage}_timing_summary.txt"
  rm -f "$summary"
  TIMING_STAGE=$stage flow "$unit" run RUN_SCRIPT="$SYN_DIR/timing.tcl" \
    RUN_LOG_NAME_STEM="${stage}_timing" || return 1
  if [[ ! -s "$summary" ]]; then
    echo "run_flow: no $stage timing summary for $unit" >&2
    return 1
  fi
  cat "$summary"
}

# fail on a negative slack or a missing line in a timing summary
check_summary() {
  local summary=$1
  awk 'NR == 1 { next }
       NF != 5 { bad = 1; next }
       $3 == "unrouted_nets" { if ($4 != 0) bad = 1; next }
       $4 !~ /^-?[0-9.]+$/ || $4 < 0 { bad = 1 }
       END { if (NR < 5) bad = 1; exit bad }' "$summary"
}

# read the router's DRC count, failing when it is missing
route_drc() {
  local json=$1
  python3 - "$json" <<'EOF_PY'
import json
import sys

key = "detailedroute__route__drc_errors"
with open(sys.argv[1]) as handle:
    data = json.load(handle)
if key not in data:
    sys.exit(f"run_flow: {key} missing from {sys.argv[1]}")
print(data[key])
EOF_PY
}

# list the combinational paths from input ports to output ports
feedthrough_unit() {
  local unit=$1
  local summary="$BUILD_DIR/$unit/reports/asap7/$unit/base/synth_feedthrough_summary.txt"
  rm -f "$summary"
  flow "$unit" run RUN_SCRIPT="$SYN_DIR/feedthrough.tcl" \
    RUN_LOG_NAME_STEM=synth_feedthrough || return 1
  if [[ ! -s "$summary" ]]; then
    echo "run_flow: no feed-through summary for $unit" >&2
    return 1
  fi
  cat "$summary"
}

# hash the file list that config.mk gives a unit and every source in it
source_hashes() {
  local unit=$1
  local list=rtl/bfy_dmc.f
  if [[ "$unit" == bfy_noc_* ]]; then
    list=rtl/bfy_noc.f
  fi
  (cd "$SYN_DIR/.." && sha256sum "$list" $(cat "$list"))
}

# synthesize one unit and record the hashes of the sources it read beside the netlist
synth_recorded() {
  local unit=$1
  local results="$BUILD_DIR/$unit/results/asap7/$unit/base"
  local hashes="$BUILD_DIR/$unit/rtl_sources.sha256"
  mkdir -p "$BUILD_DIR/$unit"
  rm -f "$results/rtl_sources.sha256"

  # Hash before the flow starts, so that an edit made during synthesis shows up as a mismatch.
  source_hashes "$unit" > "$hashes" || return 1
  flow "$unit" synth || return 1
  cp "$hashes" "$results/rtl_sources.sha256"
  echo "synth: $unit source hashes in $results/rtl_sources.sha256"
}

# synthesize one unit and time it before placement
synth_unit() {
  local unit=$1
  echo "== synth: $unit"
  synth_recorded "$unit" || return 1
  time_unit "$unit" synth || return 1

  # Skip the feed-through list for the full design. Its ports are the
  # controller's own, not unit boundaries, and the search runs once per
  # input port.
  if [[ " $PNR_UNITS " == *" $unit "* ]]; then
    feedthrough_unit "$unit" || return 1
  fi
  check_summary "$BUILD_DIR/$unit/reports/asap7/$unit/base/synth_timing_summary.txt"
}

# lay out one unit and check routing, DRC and slack at both corners
pnr_unit() {
  local unit=$1
  echo "== pnr: $unit"
  synth_recorded "$unit" || return 1
  time_unit "$unit" synth || return 1
  feedthrough_unit "$unit" || return 1
  flow "$unit" finish || return 1
  local drc
  drc=$(route_drc "$BUILD_DIR/$unit/logs/asap7/$unit/base/5_2_route.json") || return 1
  echo "pnr: $unit router DRC violations $drc"
  time_unit "$unit" final || return 1
  [[ "$drc" == 0 ]] &&
    check_summary "$BUILD_DIR/$unit/reports/asap7/$unit/base/final_timing_summary.txt"
}

case "$mode" in
  synth)
    unit=${1:-bfy_dmc_top}
    if ! synth_unit "$unit"; then
      echo "== synth: $unit has negative slack or an incomplete report"
      exit 1
    fi
    echo "== synth: $unit met timing before placement"
    ;;
  feedthrough)
    units=${*:-$PNR_UNITS}
    for unit in $units; do
      echo "== feedthrough: $unit"
      feedthrough_unit "$unit"
    done
    ;;
  place)
    unit=${1:-bfy_sched}
    echo "== place: $unit"
    flow "$unit" place
    time_unit "$unit" place
    ;;
  pnr)
    units=${*:-$PNR_UNITS}
    failures=""
    for unit in $units; do
      pnr_unit "$unit" || failures="$failures $unit"
    done
    if [[ -n "$failures" ]]; then
      echo "== pnr: failed:$failures"
      exit 1
    fi
    echo "== pnr: every unit routed with no DRC violation and no negative slack"
    ;;
  *)
    echo "usage: $0 synth [unit] | feedthrough [unit ...] | place [unit] | pnr [unit ...]" >&2
    exit 2
    ;;
esac
