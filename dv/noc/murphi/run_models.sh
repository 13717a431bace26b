#!/usr/bin/env bash
# NoC Murphi model runs
set -euo pipefail

cd "$(dirname "$0")/../../.."
model_dir=dv/noc/murphi
out_dir=build/noc_murphi
limit_seconds=${MODEL_TIME_LIMIT:-300}

# Each run is a model, a run name and the constants it is run with.
runs=(
  "bfy_noc_connection reads2_writes1_depth1 NI_READS=2 NI_WRITES=1 READ_LEN=1 WRITE_LEN=1 COPY_WRITES=1 DST_DEPTH=1"
  "bfy_noc_connection reads1_writes2_depth1 NI_READS=1 NI_WRITES=2 READ_LEN=1 WRITE_LEN=1 COPY_WRITES=0 DST_DEPTH=1"
  "bfy_noc_connection bursts2_depth2 NI_READS=1 NI_WRITES=1 READ_LEN=2 WRITE_LEN=2 COPY_WRITES=1 DST_DEPTH=2"
)

fail() {
  echo "== noc model: FAIL: $*" >&2
  exit 1
}

# check the tools
for tool in rumur gcc timeout stdbuf python3; do
  command -v "$tool" >/dev/null || fail "required tool $tool is missing"
done
cores=$(nproc)
threads=${MODEL_THREADS:-2}
[[ "$threads" =~ ^[1-9][0-9]*$ ]] || fail "MODEL_THREADS must be a positive count"
if [ "$threads" -gt "$cores" ]; then
  threads=$cores
fi
mkdir -p "$out_dir"

# Copy a model with the given constants set, and fail unless each constant
# is declared exactly once.
set_constants() {
  local source=$1 copy=$2
  shift 2
  python3 - "$source" "$copy" "$@" <<'PY' || fail "$source: cannot set the constants $*"
import re
import sys

source, copy = sys.argv[1:3]
text = open(source).read()
for setting in sys.argv[3:]:
    name, value = setting.split("=")
    text, count = re.subn(rf"^  {name}: [0-9]+;$", f"  {name}: {value};", text, flags=re.M)
    if count != 1:
        sys.exit(f"{name} is declared {count} times in {source}")
open(copy, "w").write(text)
PY
}

# generate, compile and run one model
run_one() {
  local source=$1 name=$2 run_threads=$3 log=$4
  local binary="$out_dir/$name"

  rumur --threads "$run_threads" --output "$binary.c" "$source" >"$log.gen" 2>&1 ||
    { cat "$log.gen" >&2; fail "$name: rumur could not generate the verifier"; }
  gcc -O2 -mcx16 -o "$binary" "$binary.c" -lpthread >"$log.cc" 2>&1 ||
    { cat "$log.cc" >&2; fail "$name: gcc could not compile the verifier"; }

  local start end status
  start=$(date +%s)
  set +e
  timeout "$limit_seconds" stdbuf -oL "$binary" 2>&1 | tee "$log" |
    awk '/states explored/ { if (++n % 10 == 0) { sub(/^[ \t]+/, ""); print "   " $0; fflush() } }'
  status=${PIPESTATUS[0]}
  set -e
  end=$(date +%s)
  RUN_STATUS=$status
  RUN_SECONDS=$((end - start))
  RUN_STATES=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired.*/\1/p' "$log")
}

run_models() {
  local failed=0 run model size settings name log
  for run in "${runs[@]}"; do
    read -r model size settings <<<"$run"
    name="${model}_$size"
    log="$out_dir/$name.log"
    echo "== noc model: $model, $settings, $threads threads, limit ${limit_seconds} s"
    # shellcheck disable=SC2086
    set_constants "$model_dir/$model.m" "$out_dir/$name.m" $settings
    run_one "$out_dir/$name.m" "$name" "$threads" "$log"

    # accept only a finished run that reports no error
    if [ "$RUN_STATUS" -eq 124 ]; then
      echo "== noc model: $name did not finish within ${limit_seconds} s" >&2
      failed=1
    elif [ "$RUN_STATUS" -ne 0 ] || ! grep -q "No error found" "$log" || [ -z "$RUN_STATES" ]; then
      grep -m1 -A3 "error trace" "$log" >&2 || tail -5 "$log" >&2
      echo "== noc model: $name failed, see $log" >&2
      failed=1
    else
      echo "== noc model: $name passed, $RUN_STATES states in $RUN_SECONDS s"
    fi
  done
  [ "$failed" -eq 0 ] || fail "a model run failed"
  echo "== noc model: all models passed"
}

# Apply each deliberate fault of the table, or the named ones, to a copy and
# require its error.
run_faults() {
  local table="$model_dir/model_faults.tsv" failed=0 name model settings expected copy log found
  local names
  names=$(awk -F '\t' '!/^#/ && $1 != "name" && !seen[$1]++ { print $1 }' "$table")
  [ -n "$names" ] || fail "no faults read from $table"
  if [ "$#" -gt 0 ]; then
    for name in "$@"; do
      grep -qx -F "$name" <<<"$names" || fail "no fault $name in $table"
    done
    names=$*
  fi

  for name in $names; do
    model=$(awk -F '\t' -v n="$name" '$1 == n { print $2; exit }' "$table")
    settings=$(awk -F '\t' -v n="$name" '$1 == n { print $3; exit }' "$table")
    expected=$(awk -F '\t' -v n="$name" '$1 == n { print $4; exit }' "$table")
    copy="$out_dir/faults/$name.m"
    log="$out_dir/faults/$name.log"
    mkdir -p "$out_dir/faults"
    echo "== noc fault: $name in $model, $settings"

    # shellcheck disable=SC2086
    set_constants "$model_dir/$model.m" "$copy" $settings
    python3 - "$table" "$name" "$copy" <<'PY' || fail "$name: fault text does not apply"
import sys

table, name, copy = sys.argv[1:4]
text = open(copy).read()
for line in open(table):
    fields = line.rstrip("\n").split("\t")
    if line.startswith("#") or fields[0] != name:
        continue
    old, new = (f.encode().decode("unicode_escape") for f in fields[4:6])
    if text.count(old) != 1:
        sys.exit(f"{name}: the old text occurs {text.count(old)} times in {copy}")
    text = text.replace(old, new)
open(copy, "w").write(text)
PY
    run_one "$copy" "faults/$name" "$threads" "$log"

    found=$(grep -m1 -E "Assertion failed|invariant .* failed|deadlock" "$log" || true)
    if [ "$RUN_STATUS" -eq 124 ]; then
      echo "   did not finish within ${limit_seconds} s" >&2
      failed=1
    elif [ "$expected" = "-" ]; then
      if grep -q "No error found" "$log"; then
        echo "   survives, as listed, $RUN_STATES states in $RUN_SECONDS s"
      else
        echo "   listed as missed but now caught: ${found:-no message}" >&2
        failed=1
      fi
    elif [ "$RUN_STATUS" -ne 0 ] && grep -q -F "$expected" <<<"$found"; then
      echo "   caught: $(sed 's/^[[:space:]]*//' <<<"$found")"
    else
      echo "   not caught as expected ($expected): ${found:-no error}" >&2
      failed=1
    fi
  done
  [ "$failed" -eq 0 ] || fail "a fault run did not end as listed"
  echo "== noc model: every fault ended as listed"
}

case "${1:-models}" in
  models) run_models ;;
  faults) shift; run_faults "$@" ;;
  *) fail "unknown mode ${1}, use models or faults" ;;
esac
