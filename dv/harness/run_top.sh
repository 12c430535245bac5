#!/bin/sh
# Run one top-level test, rebuilding the testbench when a source is newer: run_top.sh mem|lsx ARGS...
variant=${1:?mem or lsx}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
top=mq_decoder_$variant
list=${FILE_LIST:-rtl/mq_$variant.f}
# MQ_HARNESS_DIR moves the builds, for example to the coverage build folder
harness_dir=${MQ_HARNESS_DIR:-build/harness}
out=$harness_dir/obj_$variant

name=unnamed
previous=""
for arg in "$@"; do
  [ "$previous" = --name ] && name=$arg
  previous=$arg
done

# one build at a time, because several tests may start together
mkdir -p "$harness_dir"
if [ ! -x "$out/mq_tb" ] || [ -n "$(find rtl dv/harness dv/model dv/sampler dv/sva -type f -newer "$out/mq_tb" | head -n 1)" ]; then
  if ! flock "$harness_dir/.lock_$variant" dv/harness/build.sh "$top" "$out" "$list" > "$out.log" 2>&1; then
    tail -n 20 "$out.log"
    echo "FAIL $name: testbench build of $top failed, log in $out.log"
    exit 1
  fi
fi
exec "$out/mq_tb" "$@"
