#!/usr/bin/env bash
# =============================================================================
# run_split.sh : eqy proofs of the pipeline unit splits
# =============================================================================
# formal/eq/run_split.sh [BASE_REV]
set -euo pipefail

base=${1:-092c0c7}
jobs=${EQ_JOBS:-4}
units=(bft_l1_pipe bft_l2_pipe)

command -v eqy > /dev/null || { echo "missing tool: eqy"; exit 1; }
root=$(git rev-parse --show-toplevel)
cd "$root"

# The .eqy files read the old tree from this folder
out=build/eq-split
git worktree remove --force "$out/old" 2> /dev/null || true
rm -rf "$out"
mkdir -p "$out"
git worktree add --detach "$out/old" "$base" > /dev/null 2>&1
trap 'git worktree remove --force "$out/old"' EXIT

# Every partition must pass, so only exit 0 of eqy is a proof
status=0
for unit in "${units[@]}"; do
  start=$SECONDS
  if eqy -f -j "$jobs" -d "$out/$unit" "formal/eq/$unit.eqy" > "$out/$unit.log" 2>&1; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  partitions=$(wc -l 2> /dev/null < "$out/$unit/partition.list" || echo 0)
  printf '%-12s %-5s %5d s  %5d partitions\n' "$unit" "$result" $((SECONDS - start)) "$partitions"
done
exit $status
