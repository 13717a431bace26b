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

# synthesize one unit and time it before placement
synth_unit() {
  local unit=$1
  echo "== synth: $unit"
  flow "$unit" synth
  flow "$unit" run RUN_SCRIPT="$SYN_DIR/synth_timing.tcl" RUN_LOG_NAME_STEM=synth_timing
  local summary="$BUILD_DIR/$unit/reports/asap7/$unit/base/synth_timing_summary.txt"
  if [[ ! -s "$summary" ]]; then
    echo "run_flow: no timing summary for $unit" >&2
    return 1
  fi
  cat "$summary"
}

# read one metric from the final report, failing when it is missing
metric() {
  local json=$1
  local key=$2
  python3 - "$json" "$key" <<'EOF'
import json
import sys

with open(sys.argv[1]) as handle:
    data = json.load(handle)
if sys.argv[2] not in data:
    sys.exit(f"run_flow: {sys.argv[2]} missing from {sys.argv[1]}")
print(data[sys.argv[2]])
EOF
}

# lay out one unit and check routing, DRC and slack at both corners
pnr_unit() {
  local unit=$1
  echo "== pnr: $unit"
  flow "$unit" finish
  local logs="$BUILD_DIR/$unit/logs/asap7/$unit/base"
  local failed=0
  local drc
  drc=$(metric "$logs/5_3_route.json" detailedroute__route__drc_errors)
  echo "pnr: $unit router DRC violations $drc"
  [[ "$drc" == 0 ]] || failed=1
  for corner in WC BC; do
    for check in setup hold; do
      local slack
      slack=$(metric "$logs/6_report.json" "finish__timing__${check}__ws__corner:$corner")
      echo "pnr: $unit $corner worst $check slack $slack ps"
      if python3 -c "import sys; sys.exit(0 if float('$slack') < 0 else 1)"; then
        failed=1
      fi
    done
  done
  return $failed
}

case "$mode" in
  synth)
    unit=${1:-bfy_dmc_top}
    synth_unit "$unit"
    summary="$BUILD_DIR/$unit/reports/asap7/$unit/base/synth_timing_summary.txt"
    if awk 'NR > 1 && $4 < 0 { bad = 1 } END { exit !bad }' "$summary"; then
      echo "== synth: $unit has negative slack, see synth_timing.rpt"
      exit 1
    fi
    echo "== synth: $unit met timing before placement"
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
    echo "usage: $0 synth [unit] | pnr [unit ...]" >&2
    exit 2
    ;;
esac
