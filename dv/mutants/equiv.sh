#!/usr/bin/env bash
# Prove a row of the mutation table equivalent to the design: equiv.sh ID
set -euo pipefail
cd "$(dirname "$0")/../.."

id=${1:?row id}
table=${TABLE:-dv/mutants/mutants.tsv}
work=${BUILD:-build}/mutants/equiv/$id

IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z ${file:-} ]]; then
  echo "ERROR no row $id in $table"
  exit 1
fi
current=$(sed -n "${line}p" "$file")
if [[ $(echo "$current" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//') != "$old" ]]; then
  echo "ERROR line $line of $file no longer reads as the row's old text"
  exit 1
fi
module=$(basename "$file" .v)

# Gold and gate are the same file under two module names, the gate with the fault.
rm -rf "$work"
mkdir -p "$work"
sed "s/^module $module\\b/module ${module}_gold/" "$file" > "$work/gold.v"
MUTANT_LINE="${current%%[![:space:]]*}$new" awk -v target="$line" \
  'NR == target { print ENVIRON["MUTANT_LINE"]; next } { print }' "$file" |
  sed "s/^module $module\\b/module ${module}_gate/" > "$work/gate.v"
others=$(ls rtl/*.v | grep -v -e "/$module\\.v\$" -e '/mq_decoder' | tr '\n' ' ')

# Registers are paired by name, so induction only has to show that the
# paired state stays paired.
cat > "$work/equiv.ys" << EOF
read_slang -Irtl $others $work/gold.v $work/gate.v --top ${module}_gold --top ${module}_gate
proc
memory
opt_clean
equiv_make ${module}_gold ${module}_gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
EOF
if yosys -q -l "$work/equiv.log" "$work/equiv.ys" > /dev/null 2>&1; then
  echo "EQUIVALENT $id: $file:$line, all $(grep -oE '[0-9]+ are proven' "$work/equiv.log" | tail -n 1 | grep -oE '^[0-9]+') equivalence points proven"
else
  echo "NOT PROVEN $id: $file:$line, $(grep -E 'unproven \$equiv cells|ERROR' "$work/equiv.log" | tail -n 1)"
  exit 1
fi
