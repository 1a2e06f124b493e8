#!/bin/sh
# Check the ordering models
#
# Usage: model/run.sh [build directory]
# Every shipped configuration must pass, and every rejected rule must fail.

set -u
cd "$(dirname "$0")/.."
out=${1:-build/model}
mkdir -p "$out"
status=0

# Run one configuration: name, model, expected result, sed edits, options
check() {
  name=$1
  model=$2
  expect=$3
  edits=$4
  shift 4
  echo "model: $name"
  sed -e "$edits" "model/$model.m" > "$out/$name.m"
  if ! rumur "$@" "$out/$name.m" -o "$out/$name.c" > "$out/$name.gen.log" 2>&1 \
    || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "  FAIL: could not build, see $out/$name.gen.log"
    status=1
    return
  fi
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  if grep -q "No error found" "$out/$name.log"; then
    result=pass
  elif grep -q "error(s) found" "$out/$name.log"; then
    result=fail
  else
    result=timeout
  fi
  grep "states, .* rules fired" "$out/$name.log" | sed 's/^[[:space:]]*/  /'
  if [ "$result" = "$expect" ]; then
    echo "  ok ($result as expected)"
  else
    echo "  FAIL: $result, expected $expect (see $out/$name.log)"
    status=1
  fi
}

# Shipped rules
check pipeline queue_pipeline pass '' --pack-state off
check pipeline_r3 queue_pipeline pass \
  's/^  DEPTH: 3;/  DEPTH: 4;/; s/^  NUM_SLOTS: 3;/  NUM_SLOTS: 4;/; s/^  NUM_VALUES: 3;/  NUM_VALUES: 2;/; s/^  ALL_KINDS: true;/  ALL_KINDS: false;/' \
  --bound 9 --pack-state off
check messages ordering_messages pass ''

# Rejected rules, each with a counterexample
for rule in NEWEST_ONLY CLEAR_ON_FIRST FWD_ANY_STROBES DEP_ON_RETIRING; do
  check "pipeline_$(echo $rule | tr A-Z a-z)" queue_pipeline fail \
    "s/^  $rule: false;/  $rule: true;/"
done
for rule in NO_AUDIO_HOLD PLAN_AUDIO_GROUPS WATERMARK_ONLY; do
  check "messages_$(echo $rule | tr A-Z a-z)" ordering_messages fail \
    "s/^  $rule: false;/  $rule: true;/"
done

if [ $status -eq 0 ]; then
  echo "PASS model"
else
  echo "FAIL model"
fi
exit $status
