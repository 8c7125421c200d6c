#!/usr/bin/env bash
# =============================================================================
# run_formal.sh
# Run the SymbiYosys proofs and check their verdicts
# =============================================================================

set -uo pipefail

build=${HMK_BUILD:-build}/formal
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
expected=dv/formal/expected_fail.txt

for tool in sby yosys yosys-abc yosys-smtbmc; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool is not on PATH" >&2
    exit 1
  fi
done

mkdir -p "$build"
rm -f "$build"/*.verdict

# -----------------------------------------------------------------------------
# One proof task
# -----------------------------------------------------------------------------

# A task that ends without a PASS or FAIL from sby, or runs past the limit,
# gets the verdict ERROR, TIMEOUT or UNKNOWN and fails the target.
run_task() {
  local file=$1 task=$2 build=$3 limit=$4
  local name status
  name=$(basename "$file" .sby)
  [ -n "$task" ] && name=${name}_$task
  timeout --kill-after=10 "$limit" sby -f -d "$build/$name" "$file" $task >"$build/$name.log" 2>&1
  if [ $? -eq 124 ]; then
    status=TIMEOUT
  else
    status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$build/$name.log" | tail -n 1)
    [ -n "$status" ] || status=ERROR
  fi
  echo "$status" >"$build/$name.verdict"
  printf '%-28s %s\n' "$name" "$status"
}
export -f run_task

# -----------------------------------------------------------------------------
# All tasks, two at a time
# -----------------------------------------------------------------------------

start=$SECONDS
for file in dv/formal/*.sby; do
  tasks=$(sby --dumptasks "$file")
  if [ -z "$tasks" ]; then
    echo "$file ''"
  else
    for task in $tasks; do echo "$file $task"; done
  fi
done | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1" '"$build $limit"

# -----------------------------------------------------------------------------
# Verdicts against the list of known failures
# -----------------------------------------------------------------------------

declare -A known
if [ -f "$expected" ]; then
  while read -r name _; do
    case "$name" in '' | \#*) continue ;; esac
    known[$name]=1
  done <"$expected"
fi

passed=0
listed=0
failed=0
declare -A seen
for verdict in "$build"/*.verdict; do
  [ -e "$verdict" ] || continue
  name=$(basename "$verdict" .verdict)
  status=$(cat "$verdict")
  seen[$name]=1
  if [ "$status" = PASS ] && [ -z "${known[$name]:-}" ]; then
    passed=$((passed + 1))
  elif [ "$status" = FAIL ] && [ -n "${known[$name]:-}" ]; then
    listed=$((listed + 1))
    echo "known failure: $name (trace in $build/$name)"
  elif [ "$status" = PASS ]; then
    failed=$((failed + 1))
    echo "FAILED $name: passed but listed in $expected"
  else
    failed=$((failed + 1))
    echo "FAILED $name: $status, log in $build/$name.log"
  fi
done

for name in "${!known[@]}"; do
  if [ -z "${seen[$name]:-}" ]; then
    failed=$((failed + 1))
    echo "FAILED $name: listed in $expected but not run"
  fi
done

total=$((passed + listed + failed))
echo "formal: $passed passed, $listed known failing, $failed failed of $total in $((SECONDS - start)) s"
[ "$total" -gt 0 ] && [ "$failed" -eq 0 ]
