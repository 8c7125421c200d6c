#!/usr/bin/env bash
# =============================================================================
# check_rtl.sh
# Lint or elaborate every line of a target list
# =============================================================================

set -uo pipefail

mode=$1
targets=$2
macros=rtl/prim/macro/hmk_macro.f
undriven="-Wunassigned-variable -Wundriven-port"
limit=${CHECK_TIMEOUT:-3600}
failed=0
checked=0

limited() {
  timeout "$limit" "$@"
  local status=$?
  [ "$status" -eq 124 ] && echo "$1 stopped after $limit s"
  return "$status"
}

run_lint() {
  local filelist=$1 top=$2 define=$3
  shift 3
  echo "lint: $filelist $top $define $*"
  limited verilator --lint-only --quiet -Wall rtl/lint.vlt $define "$@" -f "$filelist" \
    --top-module "$top" || return 1
  limited slang -q -Werror $undriven $define "$@" -f "$filelist" --top "$top" || return 1
}

# Yosys defines SYNTHESIS, so RAM wrappers above 4096 bits need the macro
# models. read_slang ties undriven nets to x without a message, so slang is
# run first to report them.
run_elab() {
  local filelist=$1 top=$2 define=$3
  shift 3
  echo "elab: $filelist $top $define $*"
  limited slang -q -Werror $undriven -DSYNTHESIS $define "$@" -f "$filelist" -f $macros --top "$top" ||
    return 1
  TMPDIR=/tmp TERM=${TERM:-dumb} limited yosys -q -p "
    read_slang $define $* -f $filelist -f $macros --top $top;
    hierarchy -check -top $top;
    proc;
    flatten;
    check -assert;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  " || return 1
}

# A waiver needs a reason, on its own line or in a comment next to it
if [ "$mode" = lint ]; then
  unexplained=$(find rtl -name '*.sv' -print0 | xargs -0 awk '
    function comment(text) { return text ~ /^ *\/\/ *[A-Za-z]/ }
    pending && (FNR == 1 || !comment($0)) { print where ": waiver without a reason" }
    { pending = 0 }
    /lint_off/ && !(/lint_off[^\/]*\*\/ *\/\/ *[A-Za-z]/ || comment(previous)) {
      pending = 1
      where = FILENAME ":" FNR
    }
    { previous = $0 }
    END { if (pending) print where ": waiver without a reason" }')
  if [ -n "$unexplained" ]; then
    echo "$unexplained"
    failed=1
  fi
fi

while read -r filelist top builds extra; do
  case "$filelist" in '' | \#*) continue ;; esac
  case "$builds" in
    small) defines=("") ;;
    large) defines=("-DHMK_LARGE") ;;
    both) defines=("" "-DHMK_LARGE") ;;
    *)
      echo "$targets: unknown build '$builds' for $top"
      failed=1
      continue
      ;;
  esac
  for define in "${defines[@]}"; do
    checked=$((checked + 1))
    # shellcheck disable=SC2086
    if ! "run_$mode" "$filelist" "$top" "$define" $extra; then
      echo "FAILED $mode: $filelist $top $define $extra"
      failed=1
    fi
  done
done <"$targets"

if [ "$checked" -eq 0 ]; then
  echo "$targets lists no targets"
  exit 1
fi
[ "$failed" -eq 0 ] && echo "$mode: $checked checks passed"
exit "$failed"
