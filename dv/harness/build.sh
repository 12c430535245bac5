#!/bin/sh
# Build the top-level testbench: build.sh TOP OUTDIR FILELIST [extra verilator args]
set -e
top=${1:?top module}
outdir=${2:?output directory}
filelist=${3:?file list}
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
harness="$root/dv/harness"

# the reference model and sampler may come as headers only or as .h/.cpp pairs
model_dir=${MQ_MODEL_DIR:-$root/dv/model}
sampler_dir=${MQ_SAMPLER_DIR:-$root/dv/sampler}
extra_sources=""
for source in "$model_dir"/*.cpp "$sampler_dir"/*.cpp; do
  case $(basename "$source") in
    \*.cpp | test_* | *_test.cpp | main.cpp) ;;
    *) extra_sources="$extra_sources $source" ;;
  esac
done

defines=""
[ "$top" = mq_decoder_lsx ] && defines="-CFLAGS -DMQ_LSX"

# extra Verilator options from the environment, for example the coverage build's
extra_flags=${MQ_VERILATOR_FLAGS:-}

mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)
filelist=$(cd "$(dirname "$filelist")" && pwd)/$(basename "$filelist")
cd "$root"
verilator --cc --exe --build -j 0 -O2 --x-assign unique --x-initial unique \
  -Wno-fatal --top-module "$top" --prefix Vmq_top -Mdir "$outdir" \
  -I"$root/rtl" -f "$filelist" --assert -f "$root/dv/sva/mq_checkers.f" \
  -CFLAGS "-std=c++17 -O1 -Wall -Wextra -I$harness -I$model_dir -I$sampler_dir" $defines \
  $extra_flags "$@" \
  "$harness/mq_main.cpp" "$harness/mq_tb.cpp" "$harness/mq_scoreboard.cpp" "$harness/mq_tests.cpp" \
  "$harness/mq_monitor.cpp" "$harness/mq_perf.cpp" "$harness/mq_directed.cpp" "$harness/mq_surgery_tests.cpp" \
  "$harness/mq_release_tests.cpp" "$harness/mq_frontier_tests.cpp" "$harness/mq_stop_tests.cpp" "$harness/mq_port_tests.cpp" \
  $extra_sources -o mq_tb
