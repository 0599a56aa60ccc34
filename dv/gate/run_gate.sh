#!/usr/bin/env bash
# usage: bash dv/gate/run_gate.sh NETLIST
# Runs tb_gate on the RTL and on the synthesized netlist of vp_top with the
# PDK's cell models, and compares the output traces of the two runs.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=${1:?netlist of vp_top}
build=$root/build/gate
cells=${PDK_ROOT:?PDK_ROOT must point to the PDKs}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

for file in "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"; do
  if [ ! -s "$file" ]; then
    echo "FAIL gate: no $file"
    exit 1
  fi
done
newer=$(find "$root/rtl" -type f -newer "$netlist" | head -n 1)
if [ -n "$newer" ]; then
  echo "FAIL gate: $newer is newer than $netlist, synthesize again"
  exit 1
fi
netlist=$(realpath "$netlist")
mkdir -p "$build"
rm -f "$build"/trace_*.txt
cd "$root"

fail=0
run() {
  local name=$1
  shift
  if ! iverilog -g2012 -s tb_gate -o "$build/$name.vvp" "$@" dv/gate/tb_gate.sv \
      >"$build/$name.build.log" 2>&1; then
    grep -v 'sorry: ifnone' "$build/$name.build.log" | tail -n 20
    echo "FAIL gate $name: build"
    fail=1
    return
  fi
  local start=$SECONDS
  vvp -n "$build/$name.vvp" +trace="$build/trace_$name.txt" >"$build/$name.log" 2>&1
  if grep -q '^PASS' "$build/$name.log"; then
    echo "$name: $(grep '^PASS' "$build/$name.log"), $((SECONDS - start)) s"
  else
    grep -E '^(ERROR|FAIL)' "$build/$name.log" | head -n 20
    echo "FAIL gate $name (see $build/$name.log)"
    fail=1
  fi
}

run rtl -c rtl/vp_default.f
# the cell models' timing checks are left out, so the netlist runs with zero
# delays like the RTL
run netlist -gno-specify "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"

if [ -s "$build/trace_rtl.txt" ] && cmp -s "$build/trace_rtl.txt" "$build/trace_netlist.txt"; then
  echo "netlist and RTL outputs agree in all $(wc -l <"$build/trace_rtl.txt") traced cycles"
else
  diff "$build/trace_rtl.txt" "$build/trace_netlist.txt" | head -n 10
  echo "FAIL gate: netlist and RTL outputs differ"
  fail=1
fi
exit $fail
