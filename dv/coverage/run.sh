#!/usr/bin/env bash
# usage: dv/coverage/run.sh BENCH_DIR...
# merges the coverage data that make test wrote for every run of the benches
# (build/BENCH/logs/RUN.dat), annotates the sources and checks the line,
# branch and cover point figures with dv/coverage/summary.py.
set -u
cd "$(dirname "$0")/../.."
out=build/coverage
minimum=90
rm -rf "$out"
mkdir -p "$out"

fail() {
  echo "FAIL coverage: $*"
  exit 1
}

command -v verilator_coverage >/dev/null || fail "verilator_coverage not found"
command -v python3 >/dev/null || fail "python3 not found"
[ $# -gt 0 ] || fail "no bench given"

# one data file per run; a run that fails stops before writing its data
files=()
missing=0
for bench_dir in "$@"; do
  bench_dir=${bench_dir%/}
  bench=$(basename "$bench_dir")
  for run in $(sed -e 's/#.*//' "$bench_dir/runs" | awk 'NF { print $1 }'); do
    data=build/$bench/logs/$run.dat
    if [ -s "$data" ]; then
      files+=("$data")
    elif grep -qx "$bench/$run" dv/known_failures 2>/dev/null; then
      echo "no data from $bench/$run (listed in dv/known_failures)"
    else
      echo "no data from $bench/$run"
      missing=$((missing + 1))
    fi
  done
done
[ "$missing" -eq 0 ] || fail "$missing runs without coverage data (make test writes it)"

# data older than the sources it counts would annotate the wrong lines
newest=$(find rtl -type f -newer "$(ls -t "${files[@]}" | tail -n 1)" | head -n 1)
[ -z "$newest" ] || fail "$newest is newer than the coverage data (run make test again)"

verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge the data (see $out/merge.log)"
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" >>"$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not write $out/coverage.info"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >>"$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not annotate (see $out/merge.log)"

echo "${#files[@]} data files merged into $out/merged.dat, annotated sources in $out/annotate"
python3 dv/coverage/summary.py "$out/merged.dat" "$out/coverage.info" \
  dv/coverage/exclusions "$minimum" dv/checkers/vp_*_cover.sv | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
