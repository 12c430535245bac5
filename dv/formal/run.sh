#!/usr/bin/env bash
# Run every proof in dv/formal/ and count the results
set -uo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
limit=${FORMAL_TIMEOUT:-600}
out=$build/formal
mkdir -p "$out"

# Option or engine line of a task, for example "prove: mode prove". A file
# with no [tasks] section has one unnamed task and unprefixed lines.
section_line() {
  local file=$1 section=$2 task=$3 key=$4 prefix=""
  [[ -n $task ]] && prefix="$task:[[:space:]]*"
  sed -n "/^\[$section\]/,/^\[/p" "$file" | sed -n "s/^$prefix$key[[:space:]]*//p" | grep -v -e '^\[' -e '^[[:space:]]*$' | head -n 1
}

passed=0
failed=0

for proof in dv/formal/*.sby; do
  name=$(basename "$proof" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$proof" | grep -v '^\[' | grep -v '^[[:space:]]*$')
  proof_task=prove
  [[ -n $tasks ]] || { tasks=-; proof_task=""; }

  # Every task must pass, the covers included, or a vacuous proof would slip through.
  status=PASS
  detail=""
  start=$(date +%s)
  for task in $tasks; do
    workdir=$out/${name}_$task
    if [[ $task == - ]]; then
      workdir=$out/$name
      timeout -k 10 "$limit" sby -f -d "$workdir" "$proof" > "$workdir.log" 2>&1
    else
      timeout -k 10 "$limit" sby -f -d "$workdir" "$proof" "$task" > "$workdir.log" 2>&1
    fi
    rc=$?
    result=$(cat "$workdir/status" 2> /dev/null | awk '{print $1}')
    if [[ $rc -ne 0 || $result != PASS ]]; then
      status=FAIL
      [[ $rc -eq 124 ]] && result="timeout after $limit s"
      detail="$detail, ${task/#-/proof} ${result:-ERROR} (log $workdir.log)"
    fi
  done
  seconds=$(($(date +%s) - start))

  engine=$(section_line "$proof" engines "$proof_task" "")
  mode=$(section_line "$proof" options "$proof_task" mode)
  if [[ $mode == bmc ]]; then
    bound="depth $(section_line "$proof" options "$proof_task" depth)"
  else
    bound=unbounded
  fi

  printf '%s %-18s %-16s %-10s %4d s%s\n' "$status" "$name" "$engine" "$bound" "$seconds" "$detail"
  if [[ $status == PASS ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
