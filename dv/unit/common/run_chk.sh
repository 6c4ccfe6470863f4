#!/usr/bin/env bash
# Run the checker testbench once per planted violation and print PASS or FAIL with the reason.
sim=$1
dir=$2
args=$3
expected=(none a_push_full a_pop_empty a_valid_hold a_payload_stable a_keep_contiguous a_addr_range a_same_address a_waddr_range)
failures=()
for index in "${!expected[@]}"; do
  log=$dir/run_$index.log
  # shellcheck disable=SC2086
  timeout 60 "$sim" $args +violation=$index > "$log" 2>&1
  rc=$?
  if [ "$index" -eq 0 ]; then
    if [ $rc -ne 0 ] || ! grep -q '^TEST PASS' "$log" || grep -q 'Assertion failed' "$log"; then
      failures+=("legal traffic failed (exit $rc)")
    fi
  elif [ $rc -eq 0 ] || ! grep -q "Assertion failed in .*\.${expected[$index]}" "$log"; then
    failures+=("${expected[$index]} did not fire (exit $rc)")
  fi
done
if [ ${#failures[@]} -eq 0 ]; then
  echo "PASS"
else
  echo "FAIL ${failures[*]}"
fi
