#!/usr/bin/env bash
# Build and run one growth testbench test: run.sh NAME
set -eu
name=${1:?test name}
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=${BUILD:-build}/ut_growth
options=
# The small-queue test builds its own binary with a recheck queue of two, and
# the two-patch tests run on the lsx build's parameters
case "$name" in
  growth_recheck_hold)
    out=${BUILD:-build}/ut_growth_recheck
    options=-GRECHECK_DEPTH=2
    ;;
  growth_lsx_*)
    out=${BUILD:-build}/ut_growth_lsx
    options="+define+MQ_LSX -CFLAGS -DMQ_LSX"
    ;;
esac
mkdir -p "$out"

# Same flags as the Makefile's unit builds. The unit-% rule cannot take the
# nested -f of files.f as a prerequisite, so we build here.
verilator --cc --exe --build -j 0 --assert -Wall -O2 -CFLAGS -O2 \
  -CFLAGS "-I$root/dv/unit" --x-assign unique --x-initial unique \
  --Mdir "$out" --top-module growth_tb -o tb $options ${MQ_VERILATOR_FLAGS:-} \
  lint/waivers.vlt -f dv/unit/growth/files.f > "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL $name: build failed, log in $out/build.log"; exit 1; }

exec "$out/tb" +verilator+rand+reset+2 +verilator+seed+7 +test="$name"
