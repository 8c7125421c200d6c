#!/usr/bin/env bash
# =============================================================================
# run_model.sh
# Build and check the Murphi link models
# =============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${HMK_BUILD:-$root/build}/model
limit=300
mkdir -p "$out"

if ! command -v rumur > /dev/null; then
  apt-get update
  apt-get install -y rumur
fi

# -----------------------------------------------------------------------------
# Runs: name, model, constant overrides
# -----------------------------------------------------------------------------

# The message model is too large to hold every fault at once, so each run
# gives budget to a few kinds of fault only.
runs=(
  "msg_retry         hmk_link_msg   LOSS_MAX=1 CORRUPT_MAX=1"
  "msg_two_vcs       hmk_link_msg   NUM_VCS=2 FLITS=2 LOSS_MAX=1"
  "msg_insert        hmk_link_msg   INSERT_MAX=1 LOSS_MAX=1"
  "msg_alias         hmk_link_msg   ALIAS_MAX=1 CORRUPT_MAX=1"
  "msg_drop          hmk_link_msg   DROP_MAX=1 LOSS_MAX=1"
  "msg_death         hmk_link_msg   DEATH_MAX=1 LOSS_MAX=1"
  "msg_restart       hmk_link_msg   RESTART_MAX=1 CORRUPT_MAX=1"
  "msg_restart_twice hmk_link_msg   RESTART_MAX=2"
  "msg_drop_restart  hmk_link_msg   DROP_MAX=1 RESTART_MAX=1"
  "msg_core_reset    hmk_link_msg   RESET_MAX=1 LOSS_MAX=1"
  "pipe_loss         hmk_link_pipe  LOSS_MAX=1"
  "pipe_corrupt      hmk_link_pipe  CORRUPT_MAX=1"
  "pipe_two_vcs      hmk_link_pipe  NUM_VCS=2"
)

status=0
for run in "${runs[@]}"; do
  read -r name model overrides <<< "$run"
  source="$out/$name.m"
  cp "$root/dv/model/$model.m" "$source"
  for pair in $overrides; do
    sed -i "s/^\(  ${pair%%=*} *: *\)[0-9]*;/\1${pair#*=};/" "$source"
  done

  rumur --threads 2 --deadlock-detection off "$source" --output "$out/$name.c"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  start=$(date +%s)
  if timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1; then
    result=pass
  elif [ $? -eq 124 ]; then
    result="timeout after ${limit} s"
    status=1
  else
    result=FAIL
    status=1
  fi
  states=$(grep -a -o '[0-9]* states, [0-9]* rules fired' "$out/$name.log" | tail -1 || true)
  echo "$name: $result ($states, $(($(date +%s) - start)) s)"
done

exit $status
