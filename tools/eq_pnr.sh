#!/usr/bin/env bash
# =============================================================================
# eq_pnr.sh : eqcheck of the routed netlist against the RTL
# =============================================================================
# tools/eq_pnr.sh OUT_DIR NETLIST STAGES_DIR THREADS [source words ...]
# The RAM macros are compared at their pins.
set -euo pipefail

out=$1
netlist=$2
stages=$3
threads=$4
shift 4
sources=("$@")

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

for path in "$netlist" "$stages"; do
  test -e "$path" || { echo "eq_pnr: missing $path"; exit 1; }
done

# The macros are cells of their own Liberty files in both designs, so the
# stages of synthesis, which name them, can be read too
lib_paths=()
for lib in "${cell_libs[@]}"; do
  lib_paths+=("$lib_dir/$lib")
done
for macro in "${macros[@]}"; do
  lib_paths+=("$lib_dir/$macro.lib")
done
lib_args=()
for lib in "${lib_paths[@]}"; do
  lib_args+=(--lib "$lib")
done

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$out"
mkdir -p "$out/job/gold" "$out/job/cand"
out=$(cd "$out" && pwd -P)

# Golden: the RTL as written
gatesyn ref --top bft_top -o "$out/job/gold/ref.v" --findings "$out/ref.found" \
  "${lib_args[@]}" -D BFT_ASAP7_MACROS -f rtl/lib/macros/bft_macros.f "${sources[@]}" \
  > "$out/ref.log" 2>&1 || { tail -20 "$out/ref.log"; exit 1; }

# Candidate: the routed netlist, guided by the stages of its synthesis run
cp "$netlist" "$out/job/cand/net.v"
cp -rL "$stages" "$out/job/cand/stages"

# control_rule is off because eqcheck finds no partner in the golden for the
# last flop of the reset synchronizer, which drives every clear, even in a
# design of that synchronizer and one register (INCONCLUSIVE: control-hazard).
# Glitches on the clock and the clears are then not looked at.
liberty=$(printf "'%s', " "${lib_paths[@]}")
cat > "$out/job/job.yaml" <<JOB
input_paths:
  - 'gold/ref.v'
  - 'cand/net.v'
verilog_design1_top: 'bft_top'
verilog_design2_top: 'bft_top'
liberty_files: [${liberty%, }]
mode: reset
reset: {rst_ni: 0}
reset_cycles: 2
coarse_cells: true
golden_x: free
clock: ['clk_i']
control_rule: off
hints: ['cand/stages']
threads: $threads
budget_wall_s: 3600
JOB

# Only exit 0 is a proof
status=0
(cd "$out/job" && eqcheck --config job.yaml) > "$out/eqcheck.log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -20 "$out/eqcheck.log"
  echo "eq_pnr: no proof (eqcheck exit $status)"
  exit 1
fi
grep -h "Verdict" "$out/eqcheck.log"
