#!/usr/bin/env bash
# Run every row of the mutation table against its test, on a private copy of rtl/
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=${TABLE:-dv/mutants/mutants.tsv}
build=${BUILD:-build}
limit=${MUTANT_TIMEOUT:-900}
out=$(mkdir -p "$build/mutants" && cd "$build/mutants" && pwd)

# One job: a copy of the repository with the fault in its rtl/, so every test
# command runs unchanged and finds the mutated RTL by its usual paths. We copy
# rather than link dv/ too, because a script edited in the tree during a run
# breaks the shell that is reading it.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id mirror=$out/$id/root entry command kind name result detail status current indent
  rm -rf "$dir"
  mkdir -p "$mirror"
  for entry in "$root"/* "$root"/.[!.]*; do
    [[ -e $entry ]] || continue
    case $(basename "$entry") in
      build | .git) ;;
      *) cp -r "$entry" "$mirror/" ;;
    esac
  done

  finish() {
    printf '%s\t%s\n' "$1" "$2" > "$dir/result"
  }

  if [[ $file != - ]]; then
    current=$(sed -n "${line}p" "$mirror/$file" 2> /dev/null)
    if [[ $(echo "$current" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//') != "$old" ]]; then
      finish stale "line $line of $file no longer reads as the table's old text"
      return
    fi
    indent=${current%%[![:space:]]*}
    MUTANT_LINE="$indent$new" awk -v target="$line" 'NR == target { print ENVIRON["MUTANT_LINE"]; next } { print }' \
      "$mirror/$file" > "$dir/mutated.v"
    mv "$dir/mutated.v" "$mirror/$file"
  fi

  command=$(awk -v name="$test" '$1 == name { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' dv/tests.list)
  kind=$(awk -v name="$test" '$1 == name { print $2; exit }' dv/tests.list)
  if [[ -z $command || ( $kind != unit && $kind != top ) ]]; then
    finish error "test $test is not a unit or top test in dv/tests.list"
    return
  fi

  status=0
  # The test must not inherit an outer make or an absolute BUILD.
  (cd "$mirror" && unset BUILD MAKEFLAGS MFLAGS MAKELEVEL && timeout -k 10 "$limit" bash -c "$command") < /dev/null > "$dir/test.log" 2>&1 || status=$?
  result=$(grep -E "^(PASS|FAIL) $test(:|\$)" "$dir/test.log" | tail -n 1)
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    finish timeout "no result after $limit s"
  elif [[ $result == "FAIL $test"* && $result =~ build.*fail ]] || grep -q 'Exiting due to' "$dir/test.log"; then
    finish no-build "${result:-the testbench did not build}"
  elif [[ $result == "FAIL $test"* ]]; then
    detail=${result#"FAIL $test"}
    finish killed "${detail#: }"
  elif grep -q '%Error: .*Assertion failed' "$dir/test.log"; then
    # A bound checker of the testbench stops the simulation without a FAIL line.
    finish killed "$(grep -m 1 -o 'Assertion failed in [^:]*' "$dir/test.log")"
  elif [[ $status -eq 0 && $result == "PASS $test" ]]; then
    finish survived ""
  else
    finish error "exit status $status and no result line"
  fi

  # keep the log and the mutated file, and drop the build
  [[ -f $dir/result ]] && rm -rf "$mirror/build"
}
export -f run_one
export root out limit

if [[ ! -f $table ]]; then
  echo "ERROR no table at $table"
  exit 1
fi

# Rows, then one clean run of every test the table uses, so a test that
# already fails on the design cannot count as a kill.
jobs=$out/jobs.tsv
: > "$jobs"
declare -A waiver tests
while IFS=$'\t' read -r id file line kind old new test reason; do
  [[ $id =~ ^m[0-9]+$ ]] || continue
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >> "$jobs"
  waiver[$id]=${reason:--}
  tests[$test]=1
done < "$table"
for test in "${!tests[@]}"; do
  printf 'clean_%s\t-\t-\t-\t-\t%s\n' "$test" "$test" >> "$jobs"
done

start=$SECONDS
tr '\n' '\0' < "$jobs" |
  xargs -0 -n 1 -P "$(nproc)" bash -c 'IFS=$'"'"'\t'"'"' read -r -a row <<< "$1"; run_one "${row[@]}"' _

# Summary
killed=0
survived=0
waived=0
broken=0
while IFS=$'\t' read -r id file line old new test; do
  if [[ -f $out/$id/result ]]; then
    IFS=$'\t' read -r result detail < "$out/$id/result"
  else
    result=error
    detail="the job left no result"
  fi
  if [[ $id == clean_* ]]; then
    if [[ $result != survived ]]; then
      echo "BROKEN $test fails on the unchanged RTL ($result: $detail), log in $out/$id/test.log"
      broken=1
    fi
    continue
  fi
  case $result in
    killed)
      echo "killed    $id $file:$line by $test: $detail"
      killed=$((killed + 1))
      ;;
    survived)
      if [[ ${waiver[$id]} != - ]]; then
        echo "waived    $id $file:$line under $test: ${waiver[$id]}"
        waived=$((waived + 1))
      else
        echo "SURVIVED  $id $file:$line under $test"
      fi
      survived=$((survived + 1))
      ;;
    stale)
      echo "STALE     $id $file:$line: $detail"
      broken=1
      ;;
    *)
      echo "$(printf '%-9s' "${result^^}") $id $file:$line under $test: $detail, log in $out/$id/test.log"
      broken=1
      ;;
  esac
done < "$jobs"

echo "run time $((SECONDS - start)) s, $waived of the survivors waived"
echo "$killed killed, $survived survived"
[[ $broken -eq 0 && $survived -eq $waived ]]
