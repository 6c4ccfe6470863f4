#!/usr/bin/env bash
# Usage: prove.sh EQY_FILE MUTANT_ID WORK_DIR (from the repository root, EQY_JOBS optional)
# An .sby file instead of an .eqy file is run on the gold and the gate copy alone and must
# pass on both. That proves a property of each design, not their equivalence.
set -euo pipefail

eqy_file=$(realpath "${1:?usage: prove.sh EQY_FILE MUTANT_ID WORK_DIR}")
id=${2:?missing mutant id}
work=${3:?missing work dir}
table=dv/mutants/mutants.tsv

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "prove: $id not in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"

# The digest of the files this proof reads is taken before they are copied. A passed proof
# records it in equivalent.tsv, and make mutants skips the row only while it still matches.
digest=$(python3 scripts/mutants.py digest "$id" "$(realpath --relative-to=. "$eqy_file")")
root=$(pwd)

# GOLD AND GATE COPIES
rm -rf "$work/$id"
mkdir -p "$work/$id/gold" "$work/$id/gate"
for side in gold gate; do
  cp rtl/include/*.vh rtl/*/*.v "$work/$id/$side/"
done

target="$work/$id/gate/$(basename "$file")"
if [ "$(sed -n "${line}p" "$target" | sed 's/^[[:space:]]*//')" != "$old" ]; then
  echo "prove: $file line $line does not match the table"
  exit 1
fi
OLD="$old" NEW="$new" awk -v n="$line" \
  'NR == n { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next } { print }' \
  "$target" > "$target.new"
mv "$target.new" "$target"
if diff -q "$work/$id/gold/$(basename "$file")" "$target" > /dev/null; then
  echo "prove: mutation of $id changed nothing"
  exit 1
fi

# PROPERTY ON BOTH DESIGNS
if [ "${eqy_file##*.}" = sby ]; then
  status=0
  for side in gold gate; do
    cp "$eqy_file" "$work/$id/$side/proof.sby"
    rc=0
    (cd "$work/$id/$side" && sby -f proof.sby -d sby > sby.log 2>&1) || rc=$?
    printf 'prove: %s %s sby exit %d\n' "$id" "$side" "$rc"
    if [ "$rc" -ne 0 ] || ! grep -q 'DONE (PASS' "$work/$id/$side/sby.log"; then
      status=1
    fi
  done
  if [ "$status" -ne 0 ]; then
    echo "prove: $id property NOT PROVEN"
    exit 1
  fi
  echo "prove: $id property PROVEN ON BOTH DESIGNS, inputs $digest"
  (cd "$root" && python3 scripts/mutants.py stamp "$id" "$digest")
  exit 0
fi

# PROOF
cp "$eqy_file" "$work/$id/proof.eqy"
cd "$work/$id"
start=$(date +%s.%N)
status=0
eqy -j "${EQY_JOBS:-1}" -f proof.eqy -d eqy > eqy.log 2>&1 || status=$?
end=$(date +%s.%N)
tail -n 3 eqy.log
printf 'prove: %s eqy exit %d, %.1f s\n' "$id" "$status" "$(echo "$end - $start" | bc)"
if [ "$status" -ne 0 ] || ! grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "prove: $id NOT PROVEN"
  exit 1
fi
echo "prove: $id PROVEN EQUIVALENT, inputs $digest"
cd "$root"
python3 scripts/mutants.py stamp "$id" "$digest"
