#!/bin/sh
# Usage: run_ram_map.sh <test name> <shape>
name=$1
shape=$2
build=build/unit-ram_map
status=0

for variant in macro model; do
  log=$build/${shape}_$variant.log
  vvp -n $build/${shape}_$variant.vvp +trace=$build/${shape}_$variant.trace >"$log" 2>&1
  cat "$log"
  if [ "$(tail -n 1 "$log")" != "OK" ]; then
    echo "FAIL $variant build of $shape"
    status=1
  fi
done

if [ $status -eq 0 ] && ! cmp -s $build/${shape}_macro.trace $build/${shape}_model.trace; then
  echo "FAIL read data of the macro mapping and the behavioural model differ"
  diff $build/${shape}_macro.trace $build/${shape}_model.trace | head -20
  status=1
fi

if [ $status -eq 0 ]; then
  echo "PASS $name"
fi
exit $status
