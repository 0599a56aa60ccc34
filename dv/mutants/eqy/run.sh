#!/usr/bin/env bash
# usage: dv/mutants/eqy/run.sh ID
# proves the mutant of row ID equivalent to the product with dv/mutants/eqy/ID.eqy.
# The mutated copy is placed in build/mutants/eqy/ID/gate, the product is read as gold.
set -u
cd "$(dirname "$0")/../../.."
id=${1:?mutant id}
IFS=$'\t' read -r _ _ file line _ _ old new _ _ < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
work=build/mutants/eqy/$id
rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/gate"
ln -s ../../../../rtl "$work/gold"
if [ "$(awk -v n="$line" 'NR == n' "$file")" != "$old" ]; then
  line=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1)
  if [ "$(printf '%s\n' "$line" | grep -c .)" -ne 1 ]; then
    echo "GONE $id $file: line not found"
    exit 2
  fi
fi
awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' "$file" >"$work/gate/${file#rtl/}"
cp "dv/mutants/eqy/$id.eqy" "$work/"
(cd "$work" && eqy -j "${VP_EQY_JOBS:-2}" -f "$id.eqy") >"$work/eqy.log" 2>&1
grep -h "DONE\|Failed to prove\|ERROR" "$work/eqy.log"
grep -q "DONE (PASS" "$work/eqy.log"
