#!/usr/bin/env bash
# Proves one mutant of mutants.tsv equivalent to the original RTL with eqy.
# The mutated line goes into a copy of the RTL, never into the tree. Prints
# EQUIVALENT and exits 0 only when eqy proves every partition.
set -uo pipefail
id=$1
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
config=dv/mutants/eqy/$id.eqy
work=$root/${BUILD:-build}/mutants/eqy_$id
shopt -s nullglob

[ -f "$config" ] || { echo "$id NO_PROOF_SCRIPT"; exit 1; }
command -v eqy > /dev/null || { echo "$id NO_EQY"; exit 1; }
row=$(grep -v "^#" "$table" | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "$id NOT_IN_TABLE"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new <<< "$row"

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp rtl/*.sv "$work/gold/"
cp rtl/*.sv "$work/gate/"
cp "$config" dv/mutants/eqy/*.sv "$work/"

# The line number is a hint, as in run_mutants.sh
target=$work/gate/$(basename "$file")
if [ "$(sed -n "${line}p" "$target")" != "$old" ]; then
  line=$(OLD="$old" perl -ne 'print "$.\n" if $_ eq "$ENV{OLD}\n"' "$target")
  [ "$(printf '%s\n' "$line" | grep -c .)" -eq 1 ] || { echo "$id LINE_GONE"; exit 1; }
fi
NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$target"
cmp -s "$target" "$work/gold/$(basename "$file")" && { echo "$id NOT_APPLIED"; exit 1; }

(cd "$work" && timeout 900 eqy -f -j 2 "$id.eqy") > "$work.log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$work.log"; then
  echo "$id EQUIVALENT"
  exit 0
elif grep -q "DONE (FAIL" "$work.log"; then
  echo "$id NOT_EQUIVALENT"
else
  echo "$id EQY_ERROR rc=$rc"
fi
exit 1
