#!/usr/bin/env bash
# Draw RTL lines into the mutation table: draw.sh [CONTROL DATA], 15 of each by default
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${TABLE:-dv/mutants/mutants.tsv}
seed=${SEED:-1931}
want_control=${1:-15}
want_data=${2:-15}
faults=dv/mutants/faults.py

# The RAM wrappers are only array models and the build tops only wire a core.
# UNITS narrows the draw to the files of a replaced row.
units=${UNITS:-$(ls rtl/*.v | grep -v -e '/mq_ram_' -e '/mq_decoder_mem\.v$' -e '/mq_decoder_lsx\.v$')}

# Test of a file: the smallest unit test whose bench holds it, else a top-level test
test_for() {
  local file=$1 kind=$2 best
  best=$(python3 "$faults" unit-test "$file")
  if [[ -n $best ]]; then
    echo "$best"
    return
  fi
  case $(basename "$file" .v) in
    mq_csr) echo top_registers ;;
    mq_ingress) [[ $kind == control ]] && echo top_malformed || echo top_random_d5_z_cc ;;
    mq_weight_table | mq_growth* | mq_radius_mem | mq_cluster_tracker) echo top_weighted_random ;;
    mq_uf_* | mq_union_find) echo top_random_d5_z_cc ;;
    mq_window_manager | mq_job_queue) echo top_preempt ;;
    mq_frame | mq_commit_filter) echo top_back_to_back_d5 ;;
    *) echo top_random_d5_x_phen ;;
  esac
}

# Rows already in the table stay, and new ones only add to it. FIRST_ID keeps
# the ids of removed rows from coming back.
taken=()
next=${FIRST_ID:-1}
if [[ -f $table ]]; then
  while IFS=$'\t' read -r id file line kind _; do
    [[ $id =~ ^m([0-9]+)$ ]] || continue
    taken+=("$file:$line:$kind")
    number=$((10#${BASH_REMATCH[1]}))
    [[ $number -ge $next ]] && next=$((number + 1))
  done < "$table"
else
  mkdir -p "$(dirname "$table")"
  {
    echo "# Deliberate test faults, applied by dv/mutants/run.sh to copies of rtl/ and never to the design"
    printf 'id\tfile\tline\tclass\told\tnew\ttest\twaiver\n'
  } > "$table"
fi

# The FIFO storage array is a model like the RAM wrappers.
candidates=$(python3 "$faults" candidates $units |
  while IFS=: read -r file line kind; do
    [[ $file == rtl/mq_fifo.v ]] && sed -n "${line}p" "$file" | grep -q storage_reg && continue
    echo "$file:$line:$kind"
  done)

chosen=$(shuf --random-source=<(yes "$seed") <<< "$candidates" |
  python3 "$faults" pick "$want_control" "$want_data" ${taken[@]+"${taken[@]}"})

count=0
while IFS=: read -r file line kind; do
  [[ -n $file ]] || continue
  texts=$(python3 "$faults" fault "$file" "$line" "$seed")
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t-\n' "$next" "$file" "$line" "$kind" "$texts" "$(test_for "$file" "$kind")" >> "$table"
  next=$((next + 1))
  count=$((count + 1))
done <<< "$chosen"

echo "added $count rows to $table"
if [[ $count -ne $((want_control + want_data)) ]]; then
  echo "only $count of $((want_control + want_data)) rows could be drawn"
  exit 1
fi
