#!/usr/bin/env bash
# usage: bash syn/run_synth.sh [TOP]
# TOP defaults to vp_top; vp_xpcs synthesizes the 10GBASE-R PCS from
# syn/xpcs/config.mk into build/synth_xpcs/, and a unit name (vp_mac,
# vp_tod, ...) synthesizes that unit alone into build/synth_<unit>/.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-vp_top}
config=$root/syn/config.mk
nickname=vireo_ptp
expected_clocks=
case "$top" in
  vp_top)
    work=$root/build/synth
    expected_clocks="clk_ref clk_rx clk_dmtd"
    ;;
  vp_xpcs)
    work=$root/build/synth_xpcs
    config=$root/syn/xpcs/config.mk
    nickname=vp_xpcs
    expected_clocks="xgmii_clk tx_clk rx_clk"
    ;;
  *) work=$root/build/synth_${top#vp_} ;;
esac

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-$(nproc)}

mkdir -p "$work"
rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"

flow=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$config" DESIGN_NAME="$top" WORK_HOME="$work")
"${flow[@]}" synth

results=$work/results/ihp-sg13g2/$nickname/base
reports=$work/reports/ihp-sg13g2/$nickname/base
SLOW_LIB_FILES=$("${flow[@]}" print-SLOW_LIB_FILES | sed -n 's/^SLOW_LIB_FILES: *//p')
FAST_LIB_FILES=$("${flow[@]}" print-FAST_LIB_FILES | sed -n 's/^FAST_LIB_FILES: *//p')
export SLOW_LIB_FILES FAST_LIB_FILES

export SYN_NETLIST=$results/1_2_yosys.v
export SYN_SDC=$results/1_synth.sdc
export SYN_TOP=$top
export SYN_REPORT_DIR=$work
sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1 || {
  tail -n 20 "$work/sta.log"
  echo "synth: timing failed (see $work/sta.log)"
  exit 1
}

# every number must be found and parse
fail=0
cells=$(sed -En 's/^ *([0-9]+) +[0-9.E+-]+ +cells$/\1/p' "$reports/synth_stat.txt" | tail -n 1)
if [ -z "$cells" ]; then
  echo "synth: no cell count in $reports/synth_stat.txt"
  fail=1
fi
area=$(sed -n 's/^ *Chip area for .*: *\([0-9.]*\)$/\1/p' "$reports/synth_stat.txt" | tail -n 1)
if [ -z "$area" ]; then
  echo "synth: no chip area in $reports/synth_stat.txt"
  fail=1
fi

clocks=$(sed -n 's/^slack slow setup \([a-z_]*\) .*/\1/p' "$work/sta.log")
if [ -n "$expected_clocks" ] && [ "$(echo $clocks)" != "$expected_clocks" ]; then
  echo "synth: expected $expected_clocks in $work/sta.log, found '$(echo $clocks)'"
  fail=1
elif [ -z "$clocks" ]; then
  echo "synth: no clock in $work/sta.log"
  fail=1
fi

# Worst slack of all paths, of the paths timed by one clock (with the ports),
# and of the crossings timed by a max and min delay. A unit can lack
# crossings, a whole block has both kinds on every clock.
echo "design $top: $cells cells, area ${area:-?} um^2"
printf '%-10s %-6s %10s %10s %14s %14s %14s %14s\n' clock corner setup hold \
  "clock setup" "clock hold" "crossing setup" "crossing hold"
for clock in $clocks; do
  for corner in slow fast; do
    row=()
    for kind in slack clock crossing; do
      for check in setup hold; do
        value=$(sed -n "s/^$kind $corner $check $clock \(.*\)/\1/p" "$work/sta.log")
        if [[ $value =~ ^-?[0-9]+\.[0-9]+$ ]]; then
          :
        elif [ "$value" = none ] && [ "$kind" != slack ] && [ -z "$expected_clocks" ]; then
          :
        else
          echo "synth: $kind $clock $corner $check slack does not parse: '$value'"
          fail=1
        fi
        row+=("${value:-?}")
      done
    done
    printf '%-10s %-6s %10s %10s %14s %14s %14s %14s\n' "$clock" "$corner" "${row[@]}"
  done
done

# sampler taps and SFD capture against their budgets
source "$root/syn/tap_check.sh"
tap_check "$top" "$work/sta.log" "synth: " || fail=1

if [ "$top" = vp_top ]; then
  bash "$root/syn/unit_area.sh" "$reports/synth_stat.txt" "$top" || fail=1
fi

# vp_xpcs fails on a negative setup slack. Hold is reported only, because the
# flops that drive its output ports directly meet the 0.3 ns hold margin of
# the ports only once the layout has buffered them.
if [ "$top" = vp_xpcs ] &&
  sed -n 's/^slack [a-z]* setup [a-z_]* \(-[0-9.]*\)$/\1/p' "$work/sta.log" | grep -q .; then
  echo "synth: negative setup slack"
  fail=1
fi
exit $fail
