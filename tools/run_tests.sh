#!/usr/bin/env bash
# Run the tests of the given list files in parallel and summarize
set -u
: "${SIM:?set SIM to the simulator command, as tools/tools.mk does}"
jobs=${JOBS:-$(nproc)}
out=${OUT:-build/test}
mkdir -p "$out"

run_one() {
  local expect=$1 name=$2 flist=$3 top=$4 seed=$5
  shift 5
  local log="$OUT_DIR/$name.log"
  local start=$SECONDS
  local extra=()
  local arg
  # Start the named module from random register contents
  for arg in "$@"; do
    case "$arg" in
      +random_state=*) extra+=(--two-state="random:$seed" --two-state-module "${arg#+random_state=}") ;;
    esac
  done
  $SIM -f "$flist" --top "$top" --seed "$seed" "${extra[@]}" "$@" >"$log" 2>&1
  local rc=$?
  local verdict=FAIL
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    verdict=PASS
  fi
  local took=$((SECONDS - start))
  if [ "$expect" = xfail ]; then
    [ $verdict = PASS ] && verdict=XPASS || verdict=XFAIL
  fi
  echo "$verdict $name (${took}s)"
}
export -f run_one
export OUT_DIR="$out" SIM

# Read the lists, longest tests first so that none is left to run alone at the end
lists_reader="$(dirname "$0")/../dv/lists/test_list.py"
if ! python3 "$lists_reader" plan --run simulator "$@" >"$out/plan.txt"; then
  echo "FAIL the test lists could not be read"
  exit 1
fi

echo "Running $(wc -l <"$out/plan.txt") tests on $jobs jobs, logs in $out"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/plan.txt" | tee "$out/results.txt"

passed=$(grep -c '^PASS ' "$out/results.txt")
failed=$(grep -c -e '^FAIL ' -e '^XPASS ' "$out/results.txt")
xfailed=$(grep -c '^XFAIL ' "$out/results.txt")
echo "Known failures listed in the README: $xfailed"
grep '^XPASS ' "$out/results.txt" | sed 's/^/  now passes, remove its xfail mark: /'
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
