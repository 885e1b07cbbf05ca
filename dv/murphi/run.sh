#!/bin/sh
# Check the transparent-test models. Usage: run.sh [build directory]
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/murphi}
mkdir -p "$build"

command -v rumur >/dev/null || { echo "model: rumur not found" >&2; exit 1; }
command -v "${CC:-cc}" >/dev/null || { echo "model: no C compiler" >&2; exit 1; }

status=0
for model in tt_messages tt_pipeline; do
  rumur --output "$build/$model.c" "$here/$model.m"
  "${CC:-cc}" -std=c11 -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread

  # a model past five minutes must be cut down, so a timeout is a failure
  start=$(date +%s)
  if timeout 300 "$build/$model" > "$build/$model.log" 2>&1 \
      && grep -q "No error found" "$build/$model.log"; then
    result=pass
  else
    result=FAIL
    status=1
  fi
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$model.log" | tail -n 1)
  echo "model: $model $result, ${states:-?} states, $(( $(date +%s) - start )) s"
  [ "$result" = pass ] || sed -n '/error trace/,/End of the error trace/p' "$build/$model.log" | head -n 200
done

exit $status
