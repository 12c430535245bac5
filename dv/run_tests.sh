#!/usr/bin/env bash
# Runs every test in dv/tests.list and counts the results
set -u

build=${BUILD:-build}
limit=${TEST_TIMEOUT:-600}
logs=$build/tests
mkdir -p "$logs"

declare -A known listed
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  known[$name]=${reason:-no reason given}
done < dv/known_failures.txt

passed=0
failed=0
expected=0
broken=0

while read -r name kind command; do
  [[ -z $name || $name == \#* ]] && continue
  if [[ -n ${listed[$name]:-} || -z $command ]]; then
    echo "FAIL $name: duplicate or incomplete line in dv/tests.list"
    failed=$((failed + 1))
    continue
  fi
  listed[$name]=1

  log=$logs/$name.log
  start=$SECONDS
  status=0
  timeout -k 10 "$limit" bash -c "$command" < /dev/null > "$log" 2>&1 || status=$?
  seconds=$((SECONDS - start))
  # The result line may be followed by make's own error line.
  result=$(grep -E "^(PASS|FAIL) $name(:|\$)" "$log" | tail -n 1)

  # Only a clean exit with its own PASS line counts as a pass.
  if [[ $status -eq 0 && $result == "PASS $name" ]]; then
    if [[ -n ${known[$name]:-} ]]; then
      echo "PASS $name ($kind, ${seconds} s), listed as a known failure and can come off dv/known_failures.txt"
    else
      echo "PASS $name ($kind, ${seconds} s)"
    fi
    passed=$((passed + 1))
    continue
  fi

  # A known failure must still run to its own FAIL line. A time-out, a crash
  # or a build that never got to run the test fails whatever the list says.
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
    echo "KNOWN $name ($kind): $reason [${known[$name]}], log in $log"
    expected=$((expected + 1))
  else
    echo "FAIL $name ($kind): $reason, log in $log"
    failed=$((failed + 1))
  fi
done < dv/tests.list

for name in "${!known[@]}"; do
  if [[ -z ${listed[$name]:-} ]]; then
    echo "ERROR dv/known_failures.txt names $name, which is not in dv/tests.list"
    broken=1
  fi
done

total=$((passed + failed + expected))
if [[ $total -eq 0 ]]; then
  echo "ERROR no test ran"
  broken=1
fi

if [[ $expected -gt 0 ]]; then
  echo "$passed passed, $failed failed, $expected known"
else
  echo "$passed passed, $failed failed"
fi
[[ $failed -eq 0 && $broken -eq 0 ]]
