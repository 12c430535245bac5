#!/bin/sh
# Build and run one model self-test: run.sh NAME (dv/model/tests/test_NAME.cpp)
set -e
name=${1:?test name}
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD:-build}/model
case $out in /*) ;; *) out=$root/$out ;; esac
mkdir -p "$out/obj"
flags="-std=c++17 -O2 -Wall -Wextra -Werror"

# Library objects are shared by the tests and rebuilt when any model or sampler file changes
headers="$root/dv/model/*.h $root/dv/sampler/*.h"
objects=""
for source in "$root"/dv/model/*.cpp "$root"/dv/sampler/*.cpp; do
  object="$out/obj/$(basename "$source" .cpp).o"
  stale=0
  [ -f "$object" ] || stale=1
  for input in "$source" $headers; do
    [ "$input" -nt "$object" ] && stale=1
  done
  [ $stale -eq 1 ] && g++ $flags -c -o "$object" "$source"
  objects="$objects $object"
done

g++ $flags -o "$out/test_$name" "$root/dv/model/tests/test_$name.cpp" $objects
exec "$out/test_$name"
