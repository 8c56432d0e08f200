#!/usr/bin/env bash
# Run every formal proof task; usage: formal/run_formal.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
command -v sby > /dev/null || {
  echo "sby not found"
  echo "0 passed, 1 failed"
  exit 1
}

# Every task of every .sby file runs in its own folder, up to one per core
jobs_max=${FORMAL_JOBS:-$(nproc)}
declare -a names
for sby_file in "$root"/formal/*/*.sby; do
  proof=$(basename "$sby_file" .sby)
  # A task line may carry tags after the task name
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$/d;p}' "$sby_file" | awk '{print $1}')
  for task in $tasks; do
    name="${proof}_${task}"
    names+=("$name")
    while (($(jobs -rp | wc -l) >= jobs_max)); do
      wait -n
    done
    (
      cd "$(dirname "$sby_file")" || exit 1
      start=$(date +%s)
      sby -f -d "$build/$name" "$(basename "$sby_file")" "$task" > "$build/$name.log" 2>&1
      echo "$(($(date +%s) - start))" > "$build/$name.seconds"
    ) &
  done
done
wait

# Only a task that sby reports as PASS counts
passed=0
failed=0
for name in "${names[@]}"; do
  status=$(cat "$build/$name/status" 2>/dev/null || echo "NO STATUS")
  seconds=$(cat "$build/$name.seconds" 2>/dev/null || echo "?")
  if [[ $status == PASS* ]]; then
    passed=$((passed + 1))
    printf '%-28s PASS  %4s s\n' "$name" "$seconds"
  else
    failed=$((failed + 1))
    printf '%-28s %s  %4s s  (see %s)\n' "$name" "${status%% *}" "$seconds" "$build/$name.log"
  fi
done

if ((passed + failed == 0)); then
  failed=1
  echo "no proof tasks found"
fi
echo "$passed passed, $failed failed"
((failed == 0))
