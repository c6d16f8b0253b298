#!/usr/bin/env bash
# Run one proof folder's tasks with sby and print its result line
set -u
proof=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
dir=$(cd "$(dirname "$0")/$proof" && pwd)
sby_file=$dir/$proof.sby
tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^$')
tasks=${tasks:-prove}

start=$(date +%s)
verdict=PASS
for task in $tasks; do
  task_arg=$task
  grep -q '^\[tasks\]' "$sby_file" || task_arg=
  (cd "$dir" && timeout "${FORMAL_TIMEOUT:-3600}" sby -f -d "$out/${proof}_$task" "$proof.sby" \
    $task_arg > "$out/${proof}_$task.log" 2>&1)
  status=$(cat "$out/${proof}_$task/status" 2>/dev/null | awk '{print $1}')
  if [ "$status" != "PASS" ]; then
    verdict=FAIL
    echo "formal: $proof task $task returned ${status:-no status}, see $out/${proof}_$task.log"
  fi
done
seconds=$(($(date +%s) - start))

engine=$(sed -n '/^\[engines\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^$' | head -1 |
  sed 's/^[a-z]*: //')
mode=$(grep -E '^(prove: )?mode ' "$sby_file" | head -1 | awk '{print $NF}')
depth=$(grep -E '^(prove: )?depth ' "$sby_file" | head -1 | awk '{print $NF}')
if [ "$mode" = "prove" ]; then
  bound="unbounded (k-induction, k=$depth)"
else
  bound="bounded, depth $depth"
fi
echo "formal: $proof $verdict $engine $bound ${seconds}s"
[ "$verdict" = "PASS" ]
