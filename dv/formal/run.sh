#!/usr/bin/env bash
# Run every proof task of dv/formal/ side by side and count the results
set -uo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
limit=${FORMAL_TIMEOUT:-600}
wall_limit=${FORMAL_WALL_TIMEOUT:-$((3 * limit))}
jobs=${FORMAL_JOBS:-$(nproc)}
out=$build/formal
mkdir -p "$out"

# Option or engine line of a task, for example "prove: mode prove". A file
# with no [tasks] section has one unnamed task and unprefixed lines.
section_line() {
  local file=$1 section=$2 task=$3 key=$4 prefix=""
  [[ $task != - ]] && prefix="$task:[[:space:]]*"
  sed -n "/^\[$section\]/,/^\[/p" "$file" | sed -n "s/^$prefix$key[[:space:]]*//p" | grep -v -e '^\[' -e '^[[:space:]]*$' | head -n 1
}

# One task in its own folder. The result file holds the verdict and the
# seconds. A time-out, a tool error or an undecided proof is a failure.
# FORMAL_TIMEOUT limits the CPU time of every process of a task, so a task
# that waits on other jobs of a busy machine is not failed for it, and
# FORMAL_WALL_TIMEOUT stops a task that hangs.
run_task() {
  local proof=$1 task=$2 name workdir start rc result
  name=$(basename "$proof" .sby)
  workdir=$out/${name}_$task
  local args=("$task")
  if [[ $task == - ]]; then
    workdir=$out/$name
    args=()
  fi
  rm -f "$workdir.result"
  start=$(date +%s)
  (ulimit -S -t "$limit" && exec timeout -k 10 "$wall_limit" sby -f -d "$workdir" "$proof" "${args[@]}") < /dev/null > "$workdir.log" 2>&1
  rc=$?
  result=$(awk '{ print $1; exit }' "$workdir/status" 2> /dev/null)
  if [[ $rc -eq 124 || $rc -eq 137 ]]; then
    result=TIMEOUT
  elif [[ $rc -ne 0 || $result != PASS ]]; then
    [[ -z $result || $result == PASS ]] && result=ERROR
    grep -qs 'returncode=-24)' "$workdir.log" && result=CPULIMIT
  fi
  printf '%s %d\n' "$result" $(($(date +%s) - start)) > "$workdir.result"
}

# Tasks
proofs=()
queue=()
for proof in dv/formal/*.sby; do
  [[ -f $proof ]] || continue
  proofs+=("$proof")
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$proof" | grep -v '^\[' | grep -v '^[[:space:]]*$')
  for task in ${tasks:--}; do
    queue+=("$proof $task")
  done
done

# Run, at most FORMAL_JOBS at a time
start=$(date +%s)
running=0
for entry in "${queue[@]}"; do
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
  run_task $entry &
  running=$((running + 1))
done
wait
wall=$(($(date +%s) - start))

# Results, one line per task
passed=0
failed=0
busy=0
printf '%-8s %-30s %-6s %-17s %-10s %6s\n' result proof task engine bound time
for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  status=PASS
  for entry in "${queue[@]}"; do
    [[ ${entry% *} == "$proof" ]] || continue
    task=${entry##* }
    workdir=$out/${name}_$task
    [[ $task == - ]] && workdir=$out/$name
    result=ERROR
    seconds=0
    [[ -f $workdir.result ]] && read -r result seconds < "$workdir.result"
    busy=$((busy + seconds))

    engine=$(section_line "$proof" engines "$task" "")
    mode=$(section_line "$proof" options "$task" mode)
    case $mode in
      bmc) bound="depth $(section_line "$proof" options "$task" depth)" ;;
      cover) bound="cover $(section_line "$proof" options "$task" depth)" ;;
      *) bound=unbounded ;;
    esac

    detail=""
    if [[ $result != PASS ]]; then
      status=FAIL
      [[ $result == TIMEOUT ]] && detail="  (limit $wall_limit s)"
      [[ $result == CPULIMIT ]] && detail="  (limit $limit s of CPU time)"
      detail="$detail  log $workdir.log"
    fi
    printf '%-8s %-30s %-6s %-17s %-10s %4d s%s\n' "$result" "$name" "${task/#-/proof}" "$engine" "$bound" "$seconds" "$detail"
  done
  if [[ $status == PASS ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done

echo "$passed passed, $failed failed, ${#queue[@]} tasks in $wall s with $jobs jobs ($busy s of task time)"
[[ $failed -eq 0 && $passed -gt 0 ]]
