#!/usr/bin/env bash
# Synthesis, place and route, report check and equivalence of each block
set -u -o pipefail
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"

# Blocks as build:top, a top other than bsl_top taken from the build's list
blocks=${PNR_BLOCKS:-"small:bsl_top large:bsl_top"}
threads=${PNR_THREADS:-4}
out_root=$(realpath -m "${PNR_OUT:-build/pnr}")
router=${PNR_ROUTER:-$(command -v laypnr)}
eq_wall=${PNR_EQ_WALL:-3600}
project=$(pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

[ -n "$router" ] || { echo "pnr: laypnr not found"; exit 1; }
command -v gatesyn >/dev/null || { echo "pnr: gatesyn not found"; exit 1; }
command -v eqcheck >/dev/null || { echo "pnr: eqcheck not found"; exit 1; }

# Slow-corner cells, then the register-file macros, whose Liberty must come
# last because the first file sets the time unit
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    libs+=("$lib")
  done
done
libs+=("$lib_dir"/fakeregfile_64x64.lib "$lib_dir"/fakeregfile_128x64.lib)
lib_args=()
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "pnr: missing library $lib"; exit 1; }
  lib_args+=(--lib "$lib")
done

# Sources of a block: the common list and the build's parameters, less
# those that the top lacks
source_args() {
  local build=$1 top=$2 param
  echo -D BSL_RAM_MACROS -f rtl/bsl_common.f
  for param in $(grep '^-G' "rtl/bsl_$build.f"); do
    if [ "$top" = bsl_top ] || [ "${param#-GNUM_CHANNELS=}" = "$param" ]; then
      echo "$param"
    fi
  done
}

run_block() {
  local build=$1 top=$2
  local name=$build-$top
  local out=$out_root/$name
  local start=$SECONDS
  rm -rf "$out"
  mkdir -p "$out/synth" "$out/flow" "$out/eq/in"
  local sources
  read -r -a sources <<<"$(source_args "$build" "$top" | tr '\n' ' ')"

  echo "pnr: $name: synthesis"
  gatesyn --top "$top" --threads "$threads" --same-polarity \
    "${lib_args[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/bsl_top.sdc --stages "$out/synth/stages" --stat "$out/synth/stat.txt" \
    -o "$out/synth/$top.v" "${sources[@]}" >"$out/synth/synth.log" 2>&1 || {
      echo "pnr: $name: synthesis failed, see $out/synth/synth.log"; return 1; }
  grep -E 'FLOW-040|FLOW-042|FLOW-046' "$out/synth/synth.log" | sed "s/^/pnr: $name: /"

  # Port delays count from a virtual clock, which follows the clock tree
  # from the end of the floorplan on. Hold is repaired once more on the
  # extracted wires after detailed routing.
  echo "pnr: $name: place and route"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$project/syn/config.mk" \
    WORK_HOME="$out/flow" DESIGN_NAME="$top" OPENROAD_EXE="$router" \
    POST_FLOORPLAN_TCL="$project/tools/align_clocks.tcl" \
    POST_DETAIL_ROUTE_TCL="$project/tools/route_hold.tcl" \
    SYNTH_NETLIST_FILES="$out/synth/$top.v" NUM_CORES="$threads" \
    >"$out/flow/make.log" 2>&1 || {
      echo "pnr: $name: the flow failed, see $out/flow/make.log"; return 1; }
  local flow_time=$((SECONDS - start))

  echo "pnr: $name: report check"
  local verdict=0
  python3 syn/check_pnr.py --name "$name" --seconds "$flow_time" \
    "$out/flow" "$top" | tee "$out/check.txt" || verdict=1

  echo "pnr: $name: equivalence of the routed netlist with the RTL"
  local eq=$out/eq
  cp "$out/flow/results/asap7/$top/base/6_final.v" "$eq/in/final.v"
  cp -r "$out/synth/stages" "$eq/in/stages"
  gatesyn ref --top "$top" "${lib_args[@]}" --findings "$eq/in/ref.found" \
    -o "$eq/in/ref.v" "${sources[@]}" >"$eq/ref.log" 2>&1 || {
      echo "pnr: $name: reference failed, see $eq/ref.log"; return 1; }
  # Let an x of the reference take any value only where its findings name one
  local golden_x=free
  if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$eq/in/ref.found"; then
    golden_x=dont_care
    echo "pnr: $name: the reference holds x values, so they are taken as don't-care"
  fi
  local quoted_libs
  quoted_libs=$(printf "'%s', " "${libs[@]}")
  local clocks="'i_clk'"
  grep -q 'i_ref_clk' "$eq/in/ref.v" && clocks="'i_clk', 'i_ref_clk'"
  cat >"$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/final.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
control_rule: off
hints: ['in/stages']
threads: $threads
budget_wall_s: $eq_wall
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
  local eq_status=0
  (cd "$eq" && eqcheck --config job.yaml >run.log 2>&1) || eq_status=$?
  grep -h -o "Verdict: .*" "$eq/run.log" | sed "s/^/pnr: $name: eqcheck: /"
  if [ "$eq_status" -eq 0 ]; then
    echo "pnr: $name: equivalence PASS"
  else
    echo "pnr: $name: equivalence FAIL (exit $eq_status)"
    verdict=1
  fi

  echo "pnr: $name: done in $((SECONDS - start)) s"
  return $verdict
}

failed=0
for block in $blocks; do
  run_block "${block%%:*}" "${block#*:}" || failed=$((failed + 1))
done
echo "pnr: $(( $(wc -w <<<"$blocks") - failed )) passed, $failed failed"
[ "$failed" -eq 0 ]
