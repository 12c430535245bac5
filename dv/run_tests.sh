#!/usr/bin/env bash
# Runs every test in dv/tests.list side by side and counts the results
set -u
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
source "$root/dv/test_group.sh"
cd "$root" || exit 1

build=${BUILD:-build}
limit=${TEST_TIMEOUT:-600}
jobs=${TEST_JOBS:-$(nproc)}
logs=$build/tests
# BUILD_JOBS caps the compile jobs of every Verilator build (0 takes every core).
[[ -n ${BUILD_JOBS:-} ]] && export MQ_VERILATOR_FLAGS="${MQ_VERILATOR_FLAGS:-} --build-jobs $BUILD_JOBS"
state=$logs/state
rm -rf "$state"
mkdir -p "$logs" "$state"

# Known failures
declare -A known
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  known[$name]=${reason:-no reason given}
done < dv/known_failures.txt

# Tests and their builds
# Tests that share a binary form a group, and the first test of a group builds
# it before the others start. The top-level testbenches are built here, because
# run_top.sh would rebuild under a lock and charge the build to the first test.
declare -A listed group_of seen_group
names=()
firsts=()
rest=()
variants=()
incomplete=0
while read -r name kind command; do
  [[ -z $name || $name == \#* ]] && continue
  if [[ -n ${listed[$name]:-} || -z $command ]]; then
    echo "FAIL $name: duplicate or incomplete line in dv/tests.list"
    incomplete=$((incomplete + 1))
    continue
  fi
  listed[$name]=1
  printf '%s\n' "$command" > "$state/$name.cmd"
  printf '%s\n' "$kind" > "$state/$name.kind"
  printf '%s\n' "${known[$name]:-}" > "$state/$name.known"
  group=$(test_group "$name" "$command")
  group_of[$name]=$group
  names+=("$name")
  if [[ $group == top_* ]]; then
    [[ -z ${seen_group[$group]:-} ]] && variants+=("${group#top_}")
    seen_group[$group]=1
    rest+=("$name")
  elif [[ -z ${seen_group[$group]:-} ]]; then
    seen_group[$group]=1
    firsts+=("$name")
  else
    rest+=("$name")
  fi
done < dv/tests.list

# One test, with its verdict. Only a clean exit with its own PASS line counts
# as a pass. A known failure must still run to its own FAIL line, and a
# time-out, a crash or a build that never got to run the test fails whatever
# dv/known_failures.txt says.
run_one() {
  local name=$1 status=0 start=$SECONDS seconds result reason clean=0 kind known_reason
  local log=$logs/$name.log
  kind=$(< "$state/$name.kind")
  known_reason=$(< "$state/$name.known")
  if [[ -f $state/$name.skip ]]; then
    cp "$state/$name.skip" "$log"
    status=1
  else
    timeout -k 10 "$limit" bash "$state/$name.cmd" < /dev/null > "$log" 2>&1 &
    echo $! > "$state/$name.pid"
    { wait $! || status=$?; } 2> /dev/null
    rm -f "$state/$name.pid"
  fi
  seconds=$((SECONDS - start))
  # The result line may be followed by make's own error line.
  result=$(grep -E "^(PASS|FAIL) $name(:|\$)" "$log" | tail -n 1)

  if [[ $status -eq 0 && $result == "PASS $name" ]]; then
    if [[ -n $known_reason ]]; then
      echo "PASS $name ($kind, ${seconds} s), listed as a known failure and can come off dv/known_failures.txt"
    else
      echo "PASS $name ($kind, ${seconds} s)"
    fi
    echo PASS > "$state/$name.result"
    return
  fi

  if [[ $status -eq 124 || $status -eq 137 ]]; then
    reason="timed out after $limit s"
  elif [[ $status -gt 128 ]]; then
    reason="crashed with signal $((status - 128))"
  elif [[ $result == "FAIL $name"* ]]; then
    reason=${result#"FAIL $name"}
    reason=${reason#": "}
    clean=1
  elif [[ $status -ne 0 ]]; then
    reason="exit status $status"
  else
    reason="no PASS line"
  fi
  if [[ $clean -eq 1 && -n $known_reason ]]; then
    echo "KNOWN $name ($kind): $reason [$known_reason], log in $log"
    echo KNOWN > "$state/$name.result"
  else
    echo "FAIL $name ($kind): $reason, log in $log"
    echo FAIL > "$state/$name.result"
  fi
}
export -f run_one
export logs state limit

# timeout puts every test in a process group of its own, which an interrupt
# of this script would miss, so the groups are stopped here.
pool=""
stop_all() {
  [[ -n $pool ]] && kill -TERM "$pool" 2> /dev/null
  for pid in $(cat "$state"/*.pid 2> /dev/null); do
    kill -TERM -- "-$pid" 2> /dev/null
  done
  echo "ERROR interrupted"
  exit 1
}
trap stop_all INT TERM

run_all() {
  [[ $# -eq 0 ]] && return
  printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_item {}' &
  pool=$!
  wait "$pool"
  pool=""
}

# Top-level builds, outside the test time limit. They share the pool with the
# first tests, so TEST_JOBS also bounds the builds running at once.
harness_dir=${MQ_HARNESS_DIR:-build/harness}
mkdir -p "$harness_dir"
build_top() {
  local variant=$1 status=0
  timeout -k 10 "${BUILD_TIMEOUT:-1800}" flock "$harness_dir/.lock_$variant" dv/harness/build.sh \
    "mq_decoder_$variant" "$harness_dir/obj_$variant" "${FILE_LIST:-rtl/mq_$variant.f}" \
    > "$harness_dir/obj_$variant.log" 2>&1 &
  echo $! > "$state/@$variant.pid"
  { wait $! || status=$?; } 2> /dev/null
  rm -f "$state/@$variant.pid"
  echo "$status" > "$state/@$variant.status"
}
run_item() {
  if [[ $1 == @* ]]; then build_top "${1#@}"; else run_one "$1"; fi
}
export -f build_top run_item
export harness_dir

# First test of every other group
run_all "${variants[@]/#/@}" "${firsts[@]}"

for variant in "${variants[@]}"; do
  if [[ $(cat "$state/@$variant.status" 2> /dev/null) != 0 ]]; then
    echo "ERROR testbench build of mq_decoder_$variant failed, log in $harness_dir/obj_$variant.log"
    for name in "${rest[@]}"; do
      [[ ${group_of[$name]} == top_$variant ]] &&
        echo "FAIL $name: testbench build of mq_decoder_$variant failed" > "$state/$name.skip"
    done
  fi
done

# Remaining tests
run_all "${rest[@]}"

# Totals
passed=0
failed=$incomplete
expected=0
broken=0
for name in "${names[@]}"; do
  result=$(cat "$state/$name.result" 2> /dev/null)
  case $result in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) expected=$((expected + 1)) ;;
    FAIL) failed=$((failed + 1)) ;;
    *)
      echo "FAIL $name: no verdict, log in $logs/$name.log"
      failed=$((failed + 1))
      ;;
  esac
done

for name in "${!known[@]}"; do
  if [[ -z ${listed[$name]:-} ]]; then
    echo "ERROR dv/known_failures.txt names $name, which is not in dv/tests.list"
    broken=1
  fi
done

if [[ $((passed + failed + expected)) -eq 0 ]]; then
  echo "ERROR no test ran"
  broken=1
fi

if [[ $expected -gt 0 ]]; then
  echo "$passed passed, $failed failed, $expected known"
else
  echo "$passed passed, $failed failed"
fi
[[ $failed -eq 0 && $broken -eq 0 ]]
