#!/usr/bin/env bash
# Run one proof folder's tasks with sby and print its result line
set -u
proof=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
dir=$(cd "$(dirname "$0")/$proof" && pwd)
sby_file=$dir/$proof.sby
tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^$')
tasks=${tasks:-prove}

# value of an option or engine line, task-specific lines first
setting() {
  local section=$1 key=$2 task=$3
  local lines
  lines=$(sed -n "/^\[$section\]/,/^\[/p" "$sby_file" | grep -v '^\[' | grep -v '^$')
  local line
  line=$(echo "$lines" | grep -E "^$task: ${key}" | head -1)
  [ -n "$line" ] || line=$(echo "$lines" | grep -vE '^[a-z_]+: ' | grep -E "^${key}" | head -1)
  echo "$line" | sed "s/^$task: //"
}

start=$(date +%s)
verdict=PASS
summary=""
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

  engine=$(setting engines '' "$task")
  mode=$(setting options 'mode ' "$task" | awk '{print $2}')
  depth=$(setting options 'depth ' "$task" | awk '{print $2}')
  case "$mode" in
    prove)
      if echo "$engine" | grep -q pdr; then
        bound="unbounded (pdr)"
      else
        bound="unbounded (k-induction, k=${depth:-20})"
      fi
      ;;
    cover) bound="cover, depth ${depth:-20}" ;;
    *) bound="bounded, depth ${depth:-20}" ;;
  esac
  [ -n "$summary" ] && summary="$summary; "
  if [ -n "$task_arg" ]; then
    summary="$summary$task: $engine $bound"
  else
    summary="$summary$engine $bound"
  fi
done
seconds=$(($(date +%s) - start))

echo "formal: $proof $verdict $summary ${seconds}s"
[ "$verdict" = "PASS" ]
