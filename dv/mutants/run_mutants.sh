#!/usr/bin/env bash
# usage: dv/mutants/run_mutants.sh [--list | --row | --report] [ID...]
# applies each selected row of dv/mutants/mutants.tsv to a copy of the rtl and
# runs the row's catching test on that copy. Rows run in CI are those whose
# unit is listed in dv/mutants/ci_units. A failing run is a kill; a build
# error or a wall-clock time-out is not. A row whose bench is "eqy" is proved
# equivalent by dv/mutants/eqy/run.sh instead, which is no kill.
# --list prints the selected rows with their bench, --row runs rows without
# the report and --report only reports them, so dv/run_all can run the rows
# from its pool. Every row leaves its verdict in build/mutants/ID.result.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
jobs=${VP_MUTANT_JOBS:-$(( $(nproc) > 2 ? $(nproc) / 2 : 1 ))}
mkdir -p build/mutants

step=all
case "${1:-}" in
  --list | --row | --report)
    step=${1#--}
    shift
    ;;
esac

# mutant builds share the compiled objects of their unchanged files, and
# never carry coverage
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
export VP_COVERAGE=0

run_one() {
  verdict "$@" | tee "build/mutants/$1.result"
}

verdict() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 bench=$6 run=$7
  local work=build/mutants/$id
  if [ "$bench" = eqy ]; then
    local proof
    if proof=$(bash dv/mutants/eqy/run.sh "$id" 2>&1); then
      echo "EQUIVALENT $id (dv/mutants/eqy/$id.eqy)"
    elif printf '%s\n' "$proof" | grep -q '^GONE'; then
      echo "GONE $id $file: line not found"
    else
      echo "SURVIVED $id (not proved equivalent, see build/mutants/eqy/$id/eqy.log)"
    fi
    return
  fi
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv sw "$work/"
  local target
  target=$(awk -v n="$line" 'NR == n' "$file")
  if [ "$target" != "$old" ]; then
    line=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1)
    if [ "$(printf '%s\n' "$line" | grep -c .)" -ne 1 ]; then
      echo "GONE $id $file: line not found"
      return
    fi
  fi
  awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' "$file" >"$work/$file"
  local out rc
  out=$(cd "$work" && VP_RUN_TIMEOUT=${VP_MUTANT_TIMEOUT:-300} dv/run_bench "$bench" "$run" 2>&1)
  rc=$?
  if printf '%s\n' "$out" | grep -q "^FAIL .*/build"; then
    echo "NOBUILD $id"
  elif printf '%s\n' "$out" | grep -q "rc=124"; then
    echo "TIMEOUT $id (no kill)"
  elif [ $rc -ne 0 ] && printf '%s\n' "$out" | grep -q "^FAIL "; then
    echo "KILLED $id by $bench/$run"
  else
    echo "SURVIVED $id ($bench/$run passed)"
  fi
}
export -f run_one verdict

# selected rows, NUL-separated fields
rows() {
  grep -P '^M[0-9]+\t' "$table" | while IFS=$'\t' read -r id unit file line class op old new bench run; do
    if [ $# -gt 0 ]; then
      printf '%s\n' "$@" | grep -qx "$id" || continue
    else
      grep -qx "$unit" dv/mutants/ci_units 2>/dev/null || continue
    fi
    if [ "$bench" = - ]; then
      echo "NOTEST $id" >&2
      continue
    fi
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$bench" "$run"
  done
}

# ids of the selected rows
row_ids() {
  rows "$@" | xargs -r -0 -n 7 sh -c 'echo "$1"' _
}

case $step in
  list)
    rows "$@" 2>/dev/null | xargs -r -0 -n 7 sh -c 'echo "$1 $6"' _
    exit 0
    ;;
  row)
    rows "$@" | xargs -r -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _
    exit 0
    ;;
  all)
    for id in $(row_ids "$@" 2>/dev/null); do
      rm -f "build/mutants/$id.result"
    done
    rows "$@" 2>/dev/null | xargs -r -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ >/dev/null
    ;;
esac

selected=$(for id in $(row_ids "$@"); do
  if [ -s "build/mutants/$id.result" ]; then
    cat "build/mutants/$id.result"
  else
    echo "NORESULT $id (not run)"
  fi
done)

if [ -z "$selected" ]; then
  echo "FAIL mutants: no row selected"
  exit 1
fi
printf '%s\n' "$selected" | sort
killed=$(printf '%s\n' "$selected" | grep -c '^KILLED')
bad=0
for id in $(printf '%s\n' "$selected" | grep -E '^(SURVIVED|TIMEOUT)' | awk '{print $2}'); do
  if grep -q -P "^$id\t" dv/mutants/waivers 2>/dev/null; then
    echo "WAIVED $id: $(grep -P "^$id\t" dv/mutants/waivers | cut -f2)"
  else
    bad=$((bad + 1))
  fi
done
errors=$(printf '%s\n' "$selected" | grep -c -E '^(NOBUILD|GONE|NORESULT)')
equivalent=$(printf '%s\n' "$selected" | grep -c '^EQUIVALENT')
echo "$killed killed, $equivalent equivalent, $bad survived, $errors table errors"
[ "$bad" -eq 0 ] && [ "$errors" -eq 0 ]
