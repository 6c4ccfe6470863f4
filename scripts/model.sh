#!/usr/bin/env bash
# Model-check the ordering protocol models with rumur.
set -u -o pipefail

build=${1:?usage: model.sh BUILD_DIR}
limit=${MODEL_TIME_LIMIT:-300}
root=$(cd "$(dirname "$0")/.." && pwd)
models="ordering arb_pipe"

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: FAIL, $tool not found (rumur is the Debian package rumur)" >&2
    exit 1
  fi
done

mkdir -p "$build"
failed=0
printf '%-10s %-6s %12s %14s %8s\n' model result states rules seconds

for name in $models; do
  src="$root/model/$name.m"
  log="$build/$name.log"
  result=FAIL

  if [ ! -f "$src" ]; then
    echo "model: FAIL, $src missing" >&2
    failed=1
    continue
  fi

  # Deadlock is a state with no enabled rule. Drained states have their own idle rule.
  if ! rumur --quiet --deadlock-detection stuck --colour off \
       --output "$build/$name.c" "$src" >"$build/$name.rumur.log" 2>&1; then
    cat "$build/$name.rumur.log" >&2
    echo "model: FAIL, rumur could not translate $name" >&2
    failed=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
       >"$build/$name.cc.log" 2>&1; then
    cat "$build/$name.cc.log" >&2
    echo "model: FAIL, cc could not build $name" >&2
    failed=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))

  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1)
  states=$(echo "$summary" | awk '{print $1}')
  rules=$(echo "$summary" | awk '{print $3}')

  if [ "$status" -eq 124 ]; then
    echo "model: FAIL, $name ran past $limit s" >&2
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$summary" ]; then
    sed -n '/error trace for the error/,/^End of the error trace/p' "$log" | head -n 400 >&2
    grep -A3 'Status:' "$log" >&2
    echo "model: FAIL, $name reported an error (exit $status), full log in $log" >&2
  else
    result=pass
  fi

  printf '%-10s %-6s %12s %14s %8s\n' "$name" "$result" "${states:-none}" "${rules:-none}" "$seconds"
  [ "$result" = pass ] || failed=1
done

exit $failed
