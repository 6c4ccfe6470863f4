#!/usr/bin/env bash
set -u

case_file=$1
run_dir=$2
build_status=$3
sim=$4
result=$5
shift 5
python=${PYTHON:-python3}
generator=${TOP_GEN:-dv/stim/gen.py}
checker=${TOP_CHECK:-dv/tlm/check.py}
sim_timeout=${SIM_TIMEOUT:-900}
check_timeout=${CHECK_TIMEOUT:-600}

# Every outcome ends here with exit 0, so a failing case never stops make.
finish() {
    mkdir -p "$(dirname "$result")"
    echo "$1" > "$result"
    echo "$1" > "$run_dir/result.txt"
    exit 0
}

rm -rf "$run_dir"
mkdir -p "$run_dir"

# BUILD
if [ ! -f "$build_status" ]; then
    finish "FAIL testbench build did not run"
fi
build=$(head -n 1 "$build_status")
if [ "$build" != "PASS" ]; then
    finish "FAIL ${build#FAIL }"
fi
if [ ! -x "$sim" ]; then
    finish "FAIL testbench binary $sim is missing"
fi

# Wall, user and system seconds of each step go to times.txt, to plan the order of the cases.
TIMEFORMAT='%R %U %S'
timed() {
    local step=$1 rc spent
    shift
    { time "$@" 2>&3; } 3>&2 2> "$run_dir/time.tmp"
    rc=$?
    spent=$(tail -n 1 "$run_dir/time.tmp")
    rm -f "$run_dir/time.tmp"
    echo "$step $spent" >> "$run_dir/times.txt"
    return $rc
}

# STIMULUS
if ! timed generate timeout "$check_timeout" "$python" "$generator" --case "$case_file" \
        --out "$run_dir" > "$run_dir/gen.log" 2>&1; then
    finish "FAIL stimulus generation failed, see $run_dir/gen.log"
fi
for file in line_a.txt line_b.txt line_r.txt line_rec.txt apb.txt plusargs.txt; do
    [ -f "$run_dir/$file" ] || finish "FAIL stimulus file $file is missing"
done

# SIMULATION
read -r -a plusargs < <(head -n 1 "$run_dir/plusargs.txt"; echo)
seed=$(grep -o '+seed=[0-9]*' "$run_dir/plusargs.txt" | head -n 1 | cut -d= -f2)
seed_args=()
if [ -n "$seed" ] && [ "$seed" -gt 0 ]; then
    seed_args=("+verilator+seed+$seed")
fi
timed simulate timeout "$sim_timeout" "$sim" "+dir=$run_dir" "${plusargs[@]}" "$@" \
    "${seed_args[@]}" > "$run_dir/sim.log" 2>&1
sim_exit=$?

# CHECK
# The checker runs even after a testbench failure, so that its report is there to read.
timed check timeout "$check_timeout" "$python" "$checker" --dir "$run_dir" \
    > "$run_dir/check.log" 2>&1
check_exit=$?

# VERDICT
if [ "$sim_exit" -eq 124 ]; then
    finish "FAIL simulation wall-clock time-out after ${sim_timeout} s"
fi
if [ ! -s "$run_dir/tb_status.txt" ]; then
    finish "FAIL simulation ended without tb_status.txt (exit $sim_exit)"
fi
status=$(head -n 1 "$run_dir/tb_status.txt")
if [ "$status" = "FAIL simulation did not finish" ]; then
    first_error=$(grep -m 1 '%Error\|%Fatal' "$run_dir/sim.log")
    finish "FAIL simulation stopped (exit $sim_exit): ${first_error:-no message}"
fi
if [ "$status" != "PASS" ]; then
    finish "FAIL testbench: ${status#FAIL }"
fi
if [ "$sim_exit" -ne 0 ]; then
    finish "FAIL simulation exit $sim_exit with a passing status, see $run_dir/sim.log"
fi
if grep -q '%Error\|%Fatal\|Assertion failed' "$run_dir/sim.log"; then
    finish "FAIL simulation reported an error, see $run_dir/sim.log"
fi
if [ "$check_exit" -eq 124 ]; then
    finish "FAIL checker wall-clock time-out after ${check_timeout} s"
fi
if [ ! -s "$run_dir/verdict.txt" ]; then
    finish "FAIL checker wrote no verdict.txt (exit $check_exit), see $run_dir/check.log"
fi
verdict=$(head -n 1 "$run_dir/verdict.txt")
case "$verdict" in
    PASS*)
        if [ "$check_exit" -ne 0 ]; then
            finish "FAIL checker exit $check_exit with a passing verdict, see $run_dir/check.log"
        fi
        finish "$verdict"
        ;;
    FAIL*)
        finish "$verdict"
        ;;
    *)
        finish "FAIL unparsed verdict: $verdict"
        ;;
esac
