#!/usr/bin/env bash
# Scheduler proofs and their simulation run

set -uo pipefail
cd "$(dirname "$0")/../.."

BUILD=build/formal
SBY_FILE=dv/formal/bfy_sched.sby
KNOWN_FILE=dv/formal/known_issues.txt
JOBS=${FORMAL_JOBS:-8}
SIM_CYCLES=40000

# Proof tasks that take other tasks' properties as assumptions. Such a proof holds
# only when every task it relies on has passed in the same run.
declare -A RELIES_ON=(
  [tim_rank]="vec_rank vec_place"
  [ord_hold]="ord_entry_bmc ord_quiet_bmc"
  [tim_bank]="ord_entry_bmc ord_hold ord_early ord_quiet_bmc"
  [own_bank]="own_enter_bmc own_slot"
)

# Simulation runs: partition, staging lag, seed
SIM_RUNS=("0 0 1" "1 0 2" "0 1 3" "1 1 4")

passed=0
failed=0
unexpected=0
start=$SECONDS

declare -A known=()
declare -A result=()

report() {
  local name=$1 status=$2 detail=$3
  result[$name]=$status
  if [[ $status == pass ]]; then
    passed=$((passed + 1))
    if [[ -n ${known[$name]:-} ]]; then
      echo "formal: $name passed$detail (listed as a known issue, now passing)"
    else
      echo "formal: $name passed$detail"
    fi
  else
    failed=$((failed + 1))
    if [[ -n ${known[$name]:-} ]]; then
      echo "formal: $name FAILED ($status)$detail, known issue: ${known[$name]}"
    else
      echo "formal: $name FAILED ($status)$detail"
      unexpected=$((unexpected + 1))
    fi
  fi
}

# check the tools and inputs
missing=()
for tool in sby yosys yosys-abc verilator; do
  command -v "$tool" >/dev/null || missing+=("$tool")
done
for file in "$SBY_FILE" "$KNOWN_FILE" rtl/bfy_sched.f; do
  [[ -f $file ]] || missing+=("$file")
done
if ((${#missing[@]})); then
  echo "formal: missing ${missing[*]}"
  echo "0 passed, 1 failed"
  exit 1
fi

# read the known issues, one task or run name and its reason per line
while IFS= read -r line; do
  [[ -z $line || $line == \#* ]] && continue
  name=${line%%[[:space:]]*}
  known[$name]=$(echo "${line#"$name"}" | sed 's/^[[:space:]]*//')
done <"$KNOWN_FILE"

mkdir -p "$BUILD"

# build the testbench with every scheduler checker and the proof checker
echo "formal: building the simulation of the proof properties"
sim_dir=$BUILD/sim
if verilator --binary --timing --assert -O2 -Wno-fatal -Mdir "$sim_dir" \
  --top-module bfy_sched_formal_tb -f rtl/bfy_sched.f dv/formal/bfy_formal_pkg.sv \
  dv/formal/bfy_sched_formal_sva.sv dv/formal/bfy_sched_formal_tb.sv \
  -o bfy_sched_formal_tb >"$BUILD/sim_build.log" 2>&1; then
  sim_built=1
else
  sim_built=0
  echo "formal: simulation build failed, see $BUILD/sim_build.log"
fi

# run the concurrent forms in simulation
for run in "${SIM_RUNS[@]}"; do
  read -r part lag seed <<<"$run"
  name=sim_part${part}_lag${lag}
  log=$BUILD/$name.log
  if ((!sim_built)); then
    report "$name" "not built" ""
    continue
  fi
  echo "formal: running $name"
  "$sim_dir/bfy_sched_formal_tb" +seed="$seed" +cycles=$SIM_CYCLES +part="$part" \
    +stage_lag="$lag" +rows=4 +writes=40 +load=80 >"$log" 2>&1
  status=$?
  if ((status == 0)) && grep -q "^formal-sim: passed" "$log"; then
    report "$name" pass ", $(grep -m1 '^formal-sim: longest' "$log" | sed 's/^formal-sim: //')"
  else
    grep -E "%Error|FAILED" "$log" | head -3
    report "$name" "exit $status" ""
  fi
done

# list the proof tasks
mapfile -t tasks < <(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$SBY_FILE")
if ((${#tasks[@]} == 0)); then
  echo "formal: no tasks found in $SBY_FILE"
  report sby_tasks "none found" ""
fi

# run the proofs, a few at a time
echo "formal: running ${#tasks[@]} proof tasks, $JOBS at a time"
for task in "${tasks[@]}"; do
  while (($(jobs -rp | wc -l) >= JOBS)); do
    wait -n
  done
  (
    cd dv/formal || exit 1
    begin=$SECONDS
    sby -f bfy_sched.sby -d "../../$BUILD/$task" "$task" >"../../$BUILD/$task.log" 2>&1
    echo $((SECONDS - begin)) >"../../$BUILD/$task.seconds"
    echo "formal: $task finished after $((SECONDS - begin)) s"
  ) &
done
wait

# judge every task from its status file, never from its absence
for task in "${tasks[@]}"; do
  status_file=$BUILD/$task/status
  seconds=$(cat "$BUILD/$task.seconds" 2>/dev/null || echo "?")
  if [[ ! -f $status_file ]]; then
    report "$task" "no status" ", ${seconds} s"
    continue
  fi
  status=$(awk '{print $1; exit}' "$status_file")
  if [[ $status == PASS ]]; then
    report "$task" pass ", ${seconds} s"
  else
    grep -E "failed assertion|summary:.*(returned|Timeout)" "$BUILD/$task.log" | head -3
    report "$task" "$status" ", ${seconds} s"
  fi
done

# a proof that assumes a failed task's properties proves nothing
for task in $(printf '%s\n' "${!RELIES_ON[@]}" | sort); do
  [[ ${result[$task]:-} == pass ]] || continue
  for base in ${RELIES_ON[$task]}; do
    [[ ${result[$base]:-} == pass ]] && continue
    passed=$((passed - 1))
    failed=$((failed + 1))
    if [[ -n ${known[$base]:-} || -n ${known[$task]:-} ]]; then
      echo "formal: $task FAILED, it relies on $base, known issue"
    else
      echo "formal: $task FAILED, it relies on $base, which did not pass"
      unexpected=$((unexpected + 1))
    fi
    break
  done
done

echo "formal: finished after $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
((unexpected == 0))
