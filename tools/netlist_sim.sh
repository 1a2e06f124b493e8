#!/usr/bin/env bash
# Synthesized netlist of the small build: one top-level test and the reset check
set -u -o pipefail
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"
: "${SIM:?set SIM to the simulator command, as tools/tools.mk does}"

pnr_out=${PNR_OUT:-build/pnr}
netlist=${NETLIST:-$pnr_out/small-bsl_top/synth/bsl_top.v}
test_name=${NETLIST_TEST:-top_smoke_small}
out=$(realpath -m "${NETLIST_OUT:-$pnr_out/netlist-sim}")
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

[ -f "$netlist" ] || { echo "netlist-sim: no netlist at $netlist, run make pnr first"; exit 1; }
mkdir -p "$out"

# Rename the netlist's top, which the wrapper of the RTL's ports instantiates
sed 's/^module bsl_top(/module bsl_top_netlist(/' "$netlist" >"$out/bsl_top_netlist.v"
grep -q '^module bsl_top_netlist(' "$out/bsl_top_netlist.v" || {
  echo "netlist-sim: no module bsl_top in $netlist"; exit 1; }

cells=("$cell_dir"/*RVT*.v "$cell_dir"/empty.v)
for cell in "${cells[@]}"; do
  [ -f "$cell" ] || { echo "netlist-sim: missing cell models $cell"; exit 1; }
done

# Take the test's seed and plusargs from its list
read -r _ _ top seed plusargs < <(grep -h "^$test_name " dv/lists/*.list)
[ -n "${seed:-}" ] || { echo "netlist-sim: $test_name is in no test list"; exit 1; }

failed=0
echo "netlist-sim: $test_name on $netlist"
# shellcheck disable=SC2086
$SIM -nospecify -f dv/netlist/tb_small_netlist.f "${cells[@]}" "$out/bsl_top_netlist.v" \
  --top "$top" --seed "$seed" $plusargs >"$out/$test_name.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q "^PASS $test_name\$" "$out/$test_name.log"; then
  echo "PASS $test_name (netlist)"
else
  echo "FAIL $test_name (netlist), see $out/$test_name.log"
  failed=$((failed + 1))
fi

echo "netlist-sim: reset from unknown state"
$SIM -nospecify -f dv/netlist/reset_x_small.f "${cells[@]}" "$out/bsl_top_netlist.v" \
  --top tb_reset_x --seed 1 >"$out/reset_x.log" 2>&1
status=$?
grep '^tb_reset_x\|Error' "$out/reset_x.log" | head -n 20
if [ $status -eq 0 ] && grep -q '^PASS reset_x$' "$out/reset_x.log"; then
  echo "PASS reset_x (netlist)"
else
  echo "FAIL reset_x (netlist), see $out/reset_x.log"
  failed=$((failed + 1))
fi

echo "$((2 - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
