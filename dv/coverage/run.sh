#!/usr/bin/env bash
# Line and branch coverage of the RTL over dv/tests.list: run.sh OUTPUT_FOLDER
set -u
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
source "$root/dv/test_group.sh"
cd "$root" || exit 1
mkdir -p "${1:-build/coverage}"
out=$(cd "${1:-build/coverage}" && pwd)
jobs=${COVERAGE_JOBS:-8}
limit=${TEST_TIMEOUT:-600}

# Every build script below reads these. A BUILD given to make on its command
# line would reach the tests' own make calls through MAKEFLAGS and win over ours.
unset MAKEFLAGS MFLAGS MAKEOVERRIDES
export BUILD=$out
export MQ_HARNESS_DIR=$out/harness

# The coverage set-up of the mem build is one function of some 17,000 calls,
# which takes gcc over ten minutes. Split functions build in about one.
export MQ_VERILATOR_FLAGS="--coverage-line --coverage-user --output-split-cfuncs 1000${BUILD_JOBS:+ --build-jobs $BUILD_JOBS}"

rm -rf "$out/data" "$out/tests" "$out/annotated" "$out/merged.dat" "$out/merged.info"
mkdir -p "$out/data" "$out/tests" "$MQ_HARNESS_DIR"

declare -A known
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  known[$name]=${reason:-no reason given}
done < dv/known_failures.txt

# Tests and their builds
# The model self-tests run no RTL, so they are left out. Tests that share a
# unit binary form a group, and only the first test of a group may build it.
declare -A group_of seen_group variant_of
names=()
firsts=()
rest=()
variants=()
while read -r name kind command; do
  [[ -z $name || $name == \#* ]] && continue
  [[ $kind == model ]] && continue
  if [[ -n ${group_of[$name]:-} || -z $command ]]; then
    echo "FAIL $name: duplicate or incomplete line in dv/tests.list"
    exit 1
  fi
  printf '%s\n' "$command" > "$out/tests/$name.cmd"
  group=$(test_group "$name" "$command")
  group_of[$name]=$group
  names+=("$name")
  if [[ $group == top_* ]]; then
    variant=${group#top_}
    variant_of[$name]=$variant
    [[ -z ${seen_group[$group]:-} ]] && variants+=("$variant")
    seen_group[$group]=1
    rest+=("$name")
  elif [[ -z ${seen_group[$group]:-} ]]; then
    seen_group[$group]=1
    firsts+=("$name")
  else
    rest+=("$name")
  fi
done < dv/tests.list

if [[ ${#names[@]} -eq 0 ]]; then
  echo "ERROR no test in dv/tests.list"
  exit 1
fi

# Each test writes its data into a folder of its own. timeout gives every test
# a process group of its own, which an interrupt of this script would miss,
# so the group is noted and stopped by the trap below.
run_one() {
  local name=$1 status=0 start=$SECONDS
  export MQ_COVERAGE_DIR=$out/data/$name
  mkdir -p "$MQ_COVERAGE_DIR"
  timeout -k 10 "$limit" bash "$out/tests/$name.cmd" < /dev/null > "$out/tests/$name.log" 2>&1 &
  echo $! > "$out/tests/$name.pid"
  wait $! || status=$?
  rm -f "$out/tests/$name.pid"
  echo "$status $((SECONDS - start))" > "$out/tests/$name.status"
}
export -f run_one
export out limit

pool=""
stop_all() {
  [[ -n $pool ]] && kill -TERM "$pool" 2> /dev/null
  for pid in $(cat "$out"/tests/*.pid 2> /dev/null); do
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

start=$SECONDS

# Top-level builds
# They are built here, outside the test time limit, with the file list that
# run_top.sh would take, so the tests find their binary up to date. They share
# the pool with the first unit tests, so COVERAGE_JOBS bounds the builds too.
build_top() {
  local variant=$1 status=0
  timeout -k 10 "${BUILD_TIMEOUT:-1800}" flock "$MQ_HARNESS_DIR/.lock_$variant" dv/harness/build.sh \
    "mq_decoder_$variant" "$MQ_HARNESS_DIR/obj_$variant" "${FILE_LIST:-rtl/mq_$variant.f}" \
    > "$MQ_HARNESS_DIR/obj_$variant.log" 2>&1 &
  echo $! > "$out/tests/@$variant.pid"
  { wait $! || status=$?; } 2> /dev/null
  rm -f "$out/tests/@$variant.pid"
  echo "$status" > "$out/tests/@$variant.status"
}
run_item() {
  if [[ $1 == @* ]]; then build_top "${1#@}"; else run_one "$1"; fi
}
export -f build_top run_item

# Top-level builds, and the unit builds each with the first test of its binary
run_all "${variants[@]/#/@}" "${firsts[@]}"

declare -A build_failed
for variant in "${variants[@]}"; do
  if [[ $(cat "$out/tests/@$variant.status" 2> /dev/null) != 0 ]]; then
    echo "ERROR testbench build of mq_decoder_$variant failed, log in $MQ_HARNESS_DIR/obj_$variant.log"
    build_failed[$variant]=1
  fi
done
echo "builds done after $((SECONDS - start)) s"

# Remaining tests
runnable=()
for name in "${rest[@]}"; do
  variant=${variant_of[$name]:-}
  if [[ -n $variant && -n ${build_failed[$variant]:-} ]]; then
    echo "1 0" > "$out/tests/$name.status"
    echo "FAIL $name: testbench build of mq_decoder_$variant failed" > "$out/tests/$name.log"
  else
    runnable+=("$name")
  fi
done
run_all "${runnable[@]}"
echo "tests done after $((SECONDS - start)) s"

# Verdicts, by the rules of dv/run_tests.sh
passed=0
failed=0
expected=0
for name in "${names[@]}"; do
  log=$out/tests/$name.log
  read -r status seconds < "$out/tests/$name.status" || { status=255; seconds=0; }
  result=$(grep -E "^(PASS|FAIL) $name(:|\$)" "$log" | tail -n 1)
  if [[ $status -eq 0 && $result == "PASS $name" ]]; then
    echo "PASS $name (${seconds} s)"
    passed=$((passed + 1))
    continue
  fi
  clean=0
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
  if [[ $clean -eq 1 && -n ${known[$name]:-} ]]; then
    echo "KNOWN $name: $reason [${known[$name]}], log in $log"
    expected=$((expected + 1))
  else
    echo "FAIL $name: $reason, log in $log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed, $expected known"

# Merge
# A test that wrote no data fails the run, even when it passed.
broken=0
data_files=()
for name in "${names[@]}"; do
  files=("$out/data/$name"/*.dat)
  if [[ ! -f ${files[0]} ]]; then
    echo "ERROR $name wrote no coverage data"
    broken=1
    continue
  fi
  data_files+=("${files[@]}")
done
if [[ ${#data_files[@]} -eq 0 ]]; then
  echo "ERROR no coverage data in $out/data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data_files[@]}" ||
  { echo "ERROR verilator_coverage could not merge the data files"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" ||
  { echo "ERROR verilator_coverage could not write $out/merged.info"; exit 1; }
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" > /dev/null ||
  { echo "ERROR verilator_coverage could not annotate the sources"; exit 1; }

# Report
python3 dv/coverage/report.py --info "$out/merged.info" --exclusions dv/coverage_exclusions.txt \
  --logs "$out/tests" --tests "${names[*]}" || broken=1
echo "annotated sources in $out/annotated, lcov data in $out/merged.info"

[[ $failed -eq 0 && $broken -eq 0 ]]
