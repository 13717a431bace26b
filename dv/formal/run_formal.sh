#!/usr/bin/env bash
# Scheduler proofs and their simulation run

set -uo pipefail
cd "$(dirname "$0")/../.."

BUILD=build/formal
SBY_FILE=dv/formal/bfy_sched.sby
RESULTS=$BUILD/results.tsv
JOBS=${FORMAL_JOBS:-$(nproc)}
SIM_CYCLES=40000
SIM_TIMEOUT=900

# A task whose sby run outlives its own time-out by this much is stopped here,
# and leaves no status, so it fails.
GUARD_SECONDS=120

# Simulation runs: partition, seed
SIM_RUNS=("0 1" "1 2" "0 3" "1 4")

start=$SECONDS

# check the tools and inputs
missing=()
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 verilator python3 timeout; do
  command -v "$tool" >/dev/null || missing+=("$tool")
done
for file in "$SBY_FILE" dv/known_issues.txt dv/known_issues.py dv/formal/formal_report.py \
  rtl/bfy_sched.f; do
  [[ -f $file ]] || missing+=("$file")
done
if ((${#missing[@]})); then
  echo "formal: FAIL missing ${missing[*]}"
  echo "0 passed, 1 failed, 0 known issues"
  exit 1
fi

rm -rf "$BUILD"
mkdir -p "$BUILD"
: >"$RESULTS"

record() {
  printf '%s\t%s\t%s\t%s\n' "$1" "$2" "$3" "$4" >>"$RESULTS"
}

# build the testbench with every scheduler checker and the proof checker, then
# run the concurrent forms
simulate() {
  local begin=$SECONDS sim_dir=$BUILD/sim
  echo "formal: building the simulation of the proof properties"
  if ! timeout "$SIM_TIMEOUT" verilator --binary --timing --assert -O2 -Wno-fatal \
    -Mdir "$sim_dir" --top-module bfy_sched_formal_tb -f rtl/bfy_sched.f \
    dv/formal/bfy_formal_pkg.sv dv/formal/bfy_sched_formal_sva.sv \
    dv/formal/bfy_sched_formal_tb.sv -o bfy_sched_formal_tb >"$BUILD/sim_build.log" 2>&1; then
    echo "formal: simulation build failed, see $BUILD/sim_build.log"
    for run in "${SIM_RUNS[@]}"; do
      read -r part seed <<<"$run"
      record "sim_part${part}_seed${seed}" "not built" "$((SECONDS - begin))" ""
    done
    return
  fi
  for run in "${SIM_RUNS[@]}"; do
    read -r part seed <<<"$run"
    local name=sim_part${part}_seed${seed} log=$BUILD/sim_part${part}_seed${seed}.log
    echo "formal: running $name"
    timeout "$SIM_TIMEOUT" "$sim_dir/bfy_sched_formal_tb" +seed="$seed" +cycles=$SIM_CYCLES \
      +part="$part" +rows=4 +writes=40 +load=80 >"$log" 2>&1
    local status=$?
    if ((status == 0)) && grep -q "^formal-sim: passed" "$log"; then
      record "$name" pass "$((SECONDS - begin))" \
        "$(grep '^formal-sim: longest' "$log" | sed 's/^formal-sim: //' | paste -sd ';' |
          sed 's/;/, /')"
    else
      grep -E "%Error|FAILED" "$log" | head -3
      record "$name" "exit $status" "$((SECONDS - begin))" ""
    fi
  done
}

# run one proof task under its own time-out and a guard
prove() {
  local task=$1 begin=$SECONDS limit
  limit=$(awk -v task="$task" '/^\[options\]/ {on = 1; next} /^\[/ {on = 0}
    on && $1 == task ":" && $2 == "timeout" {print $3; exit}' "$SBY_FILE")
  limit=${limit:-600}
  echo "formal: starting $task, time-out $limit s"
  (cd dv/formal && timeout --kill-after=10 $((limit + GUARD_SECONDS)) \
    sby -f bfy_sched.sby -d "../../$BUILD/$task" "$task") >"$BUILD/$task.log" 2>&1
  local seconds=$((SECONDS - begin)) status_file=$BUILD/$task/status state
  if [[ ! -f $status_file ]]; then
    state="no status"
  else
    state=$(awk '{print $1; exit}' "$status_file")
  fi
  if [[ $state == PASS ]]; then
    record "$task" pass "$seconds" ""
    echo "formal: $task passed after $seconds s"
  else
    grep -E "failed assertion|summary:.*(returned|Timeout)" "$BUILD/$task.log" | head -3
    record "$task" "${state,,}" "$seconds" ""
    echo "formal: $task ended ${state,,} after $seconds s"
  fi
}

# list the proof tasks, longest first as the sby file orders them
mapfile -t tasks < <(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' \
  "$SBY_FILE")
if ((${#tasks[@]} == 0)); then
  echo "formal: no tasks found in $SBY_FILE"
  record sby_tasks "none found" 0 ""
fi
sim_names=()
for run in "${SIM_RUNS[@]}"; do
  read -r part seed <<<"$run"
  sim_names+=("sim_part${part}_seed${seed}")
done

# run the proofs and the simulation, a few at a time
echo "formal: running ${#tasks[@]} proof tasks and the simulation, $JOBS at a time"
for item in simulation "${tasks[@]}"; do
  while (($(jobs -rp | wc -l) >= JOBS)); do
    wait -n
  done
  if [[ $item == simulation ]]; then
    simulate &
  else
    prove "$item" &
  fi
done
wait

echo "formal: finished after $((SECONDS - start)) s"
python3 dv/formal/formal_report.py "$RESULTS" --expect "${tasks[@]}" "${sim_names[@]}"
