#!/usr/bin/env bash
# Run every proof under dv/formal and print one line per proof task
set -u
: "${SBY:?set SBY to the prover command, as tools/tools.mk does}"
: "${SIM:?set SIM to the simulator command, as tools/tools.mk does}"
out=${OUT:-build/formal}
limit=${FORMAL_TIMEOUT:-1800}
export TMPDIR=${TMPDIR:-/tmp}
mkdir -p "$out"

# List the tasks of a proof file, or one empty task when it has none
tasks_of() {
  awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$1"
}

# Read the mode and depth that apply to a task
option_of() {
  local file=$1 task=$2 key=$3
  awk -v task="$task" -v key="$key" '
    /^\[options\]/ {on = 1; next}
    /^\[/ {on = 0}
    on && NF {
      line = $0
      if (line ~ /^[A-Za-z0-9_ ]+:/) {
        split(line, parts, ":")
        n = split(parts[1], names, " ")
        hit = 0
        for (i = 1; i <= n; i++) if (names[i] == task) hit = 1
        if (!hit) next
        line = substr(line, index(line, ":") + 1)
      }
      split(line, words, " ")
      if (words[1] == key) value = words[2]
    }
    END {print value}' "$file"
}

# Count the source files of a proof file
files_of() {
  awk '/^\[files\]/ {on = 1; next} /^\[/ {on = 0} on && NF' "$1" | wc -l
}

# Run one proof task and write its result line
run_task() {
  local file=$1 task=$2 label=$3 mode=$4 depth=$5
  local dir="$out/${label/:/_}"
  local args=()
  [ "$task" != "-" ] && args=("$task")
  echo "formal: running $label ($mode)" >&2
  local start=$SECONDS
  timeout "$limit" $SBY -f -d "$dir" "$file" "${args[@]}" >"$dir.log" 2>&1
  local rc=$?
  local result=ERROR
  if [ -f "$dir/status" ]; then
    result=$(awk '{print $1; exit}' "$dir/status")
  fi
  [ $rc -eq 124 ] && result=TIMEOUT
  [ $rc -ne 0 ] && [ "$result" = PASS ] && result=ERROR
  local cpu
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$dir.log" | tail -1)
  {
    printf '%-36s %-8s %-12s %s (%ds, %ss)\n' "$label" "$mode" "$depth" "$result" $((SECONDS - start)) "${cpu:-?}"
    if [ "$result" != PASS ]; then
      grep -E "failed assertion|Assert failed|ERROR" "$dir.log" | head -5 | sed 's/^/    /'
    fi
  } >"$dir.result"
}
export -f run_task
export out limit SBY

# List every task with its mode and depth
: >"$out/tasks.txt"
: >"$out/order.txt"
for file in dv/formal/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(tasks_of "$file")
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    label=$name
    [ "$task" != "-" ] && label="$name:$task"
    mode=$(option_of "$file" "$task" mode)
    depth=$(option_of "$file" "$task" depth)
    case "$mode" in
      prove) depth=unbounded ;;
      *) depth=${depth:-20} ;;
    esac
    rm -f "$out/${label/:/_}.result"
    echo "$file $task $label $mode $depth" >>"$out/tasks.txt"
    echo "$(files_of "$file") $file $task $label $mode $depth" >>"$out/order.txt"
  done
done

if [ ! -s "$out/tasks.txt" ]; then
  echo "formal: no proof found"
  exit 1
fi

# Run the tasks, FORMAL_JOBS at a time. The proofs with the most source
# files start first, because the longest proof would otherwise start last
# and end the run alone.
sort -s -k1,1nr "$out/order.txt" | cut -d' ' -f2- \
  | xargs -P "${FORMAL_JOBS:-1}" -L 1 bash -c 'run_task "$@"' _

failed=0
count=0
printf '%-36s %-8s %-12s %s\n' "proof" "mode" "depth" "result (wall, process seconds)"
while read -r file task label mode depth; do
  count=$((count + 1))
  result_file="$out/${label/:/_}.result"
  if [ ! -f "$result_file" ]; then
    printf '%-36s %-8s %-12s %s\n' "$label" "$mode" "$depth" "ERROR (no result)"
    failed=$((failed + 1))
    continue
  fi
  cat "$result_file"
  awk 'NR == 1 {exit !($4 == "PASS")}' "$result_file" || failed=$((failed + 1))
done <"$out/tasks.txt"

# Run the concurrent forms of the same properties in the simulator
echo "formal: running the concurrent assertions in the simulator" >&2
start=$SECONDS
$SIM -f dv/formal/bsl_formal.f --top bsl_formal_tb --seed 1 >"$out/sva.log" 2>&1
rc=$?
result=FAIL
if [ $rc -eq 0 ] && grep -q "^PASS bsl_formal_tb\$" "$out/sva.log"; then
  result=PASS
fi
count=$((count + 1))
[ "$result" = PASS ] || failed=$((failed + 1))
printf '%-36s %-8s %-12s %s (%ds)\n' "bsl_formal_tb" "sim" "20000 cycles" "$result" $((SECONDS - start))
[ "$result" = PASS ] || grep -E "ERROR|Error|error" "$out/sva.log" | head -5 | sed 's/^/    /'

if [ $failed -ne 0 ]; then
  echo "formal: $failed of $count runs did not pass"
  exit 1
fi
echo "formal: all $count runs passed"
