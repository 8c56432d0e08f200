#!/usr/bin/env bash
# Run the formal proof tasks; usage: formal/run_formal.sh [build folder] [proof ...]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
shift $(($# > 0 ? 1 : 0))
command -v sby > /dev/null || {
  echo "sby not found"
  echo "0 passed, 1 failed"
  exit 1
}

# Proofs named on the command line, or every proof. A name without its
# folder fails rather than leaving its tasks out.
declare -a sby_files
if (($# == 0)); then
  sby_files=("$root"/formal/*/*.sby)
else
  for proof in "$@"; do
    if [[ ! -f $root/formal/$proof/$proof.sby ]]; then
      echo "no proof $proof (formal/$proof/$proof.sby)"
      echo "0 passed, 1 failed"
      exit 1
    fi
    sby_files+=("$root/formal/$proof/$proof.sby")
  done
fi

# Every task of every .sby file runs in its own folder, up to one per core
jobs_max=${FORMAL_JOBS:-$(nproc)}
declare -a names
for sby_file in "${sby_files[@]}"; do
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
