#!/usr/bin/env bash
# =============================================================================
# eq_unit.sh : eqcheck of one unit against an earlier revision
# =============================================================================
# tools/eq_unit.sh TOP BASE_REV OUT_DIR [source words ...]
# The source words (-f LIST, -G NAME=VALUE, -D NAME) are read in the old tree
# and the present one alike. RAM macros stay black boxes, compared at their pins.
set -euo pipefail

top=$1
base=$2
out=$3
shift 3
sources=("$@")

root=$(git rev-parse --show-toplevel)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
lib_dir=$platform/lib/NLDM
cell_libs=(
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
macros=(
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64
  fakeram7_256x32 fakeram_256x64 fakeram_256x128
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46)

lib_args=()
lib_paths=()
for lib in "${cell_libs[@]}"; do
  lib_args+=(--lib "$lib_dir/$lib")
  lib_paths+=("$lib_dir/$lib")
done
box_args=(-D BFT_ASAP7_MACROS -f rtl/lib/macros/bft_macros.f)
for macro in "${macros[@]}"; do
  box_args+=(--blackbox "$macro")
done

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$out"
mkdir -p "$out/job/gold" "$out/job/cand"
out=$(cd "$out" && pwd -P)
old_tree=$out/old_tree
git -C "$root" worktree add --detach -f "$old_tree" "$base" > /dev/null 2>&1

# Golden: the unit at the base revision, as written
(cd "$old_tree" && gatesyn ref --top "$top" -o "$out/job/gold/ref.v" \
  "${box_args[@]}" "${sources[@]}") > "$out/ref.log" 2>&1 \
  || { tail -20 "$out/ref.log"; git -C "$root" worktree remove --force "$old_tree"; exit 1; }
git -C "$root" worktree remove --force "$old_tree"

# Candidate: the present unit, synthesized. --keep-power-up keeps registers
# that no reset sets: without it gatesyn folds one that only ever loads a
# constant (cru_out_q.tx of bft_l2_mshr) into that constant, which differs
# from the golden before its first load, and no unit holding one can pass.
(cd "$root" && gatesyn --top "$top" "${lib_args[@]}" --period 2500 --same-polarity --keep-power-up \
  --stages "$out/job/cand/stages" -o "$out/job/cand/net.v" \
  "${box_args[@]}" "${sources[@]}") > "$out/synth.log" 2>&1 \
  || { tail -20 "$out/synth.log"; exit 1; }

liberty=$(printf "'%s', " "${lib_paths[@]}")
cat > "$out/job/job.yaml" <<JOB
input_paths:
  - ['gold/ref.v', 'gold/ref.v.boxes']
  - ['cand/net.v', 'gold/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liberty%, }]
mode: reset
reset: {rst_ni: 0}
reset_cycles: 2
coarse_cells: true
golden_x: free
clock: ['clk_i']
hints: ['cand/stages']
budget_wall_s: 1800
JOB

# Only exit 0 is a proof
(cd "$out/job" && eqcheck --config job.yaml) > "$out/eqcheck.log" 2>&1 \
  || { tail -20 "$out/eqcheck.log"; echo "eq_unit $top: no proof"; exit 1; }
grep -h "Verdict" "$out/eqcheck.log"
