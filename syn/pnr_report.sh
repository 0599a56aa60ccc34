#!/usr/bin/env bash
# usage: bash syn/pnr_report.sh RUN_DIR...
# RUN_DIR is a layout folder of make pnr (build/pnr_<unit>).
set -uo pipefail

source "$(dirname "$0")/tap_check.sh"

fail=0
complain() {
  echo "pnr: $run: $*"
  fail=1
}

number='-?[0-9]+(\.[0-9]+)?'

for run in "$@"; do
  reports=$run/reports/ihp-sg13g2/vireo_ptp/base
  signoff=$reports/6_signoff.rpt
  drc=$reports/5_route_drc.rpt

  if [ ! -s "$signoff" ]; then
    complain "no $signoff"
    continue
  fi
  if [ ! -f "$drc" ]; then
    complain "no $drc"
    continue
  fi

  design='' cells='' area='' utilization='' unrouted=''
  declare -A setup=() hold=()
  clocks=()
  while read -r line; do
    if [[ $line =~ ^design\ (vp_[a-z]+)$ ]]; then
      design=${BASH_REMATCH[1]}
    elif [[ $line =~ ^cells\ ([0-9]+)$ ]]; then
      cells=${BASH_REMATCH[1]}
    elif [[ $line =~ ^area\ ([0-9.]+)$ ]]; then
      area=${BASH_REMATCH[1]}
    elif [[ $line =~ ^utilization\ ([0-9.]+)$ ]]; then
      utilization=${BASH_REMATCH[1]}
    elif [[ $line =~ ^unrouted\ ([0-9]+)$ ]]; then
      unrouted=${BASH_REMATCH[1]}
    elif [[ $line =~ ^slack\ (slow|fast)\ (setup|hold)\ (clk_[a-z]+)\ ($number)$ ]]; then
      key="${BASH_REMATCH[3]} ${BASH_REMATCH[1]}"
      if [ "${BASH_REMATCH[2]}" = setup ]; then
        setup[$key]=${BASH_REMATCH[4]}
      else
        hold[$key]=${BASH_REMATCH[4]}
      fi
      [[ " ${clocks[*]} " == *" ${BASH_REMATCH[3]} "* ]] || clocks+=("${BASH_REMATCH[3]}")
    elif [[ $line =~ ^(tap|sfd)\  ]]; then
      continue
    else
      complain "unparsed line in $signoff: '$line'"
    fi
  done <"$signoff"

  for field in design cells area utilization unrouted; do
    [ -n "${!field}" ] || complain "no $field in $signoff"
  done
  [ ${#clocks[@]} -gt 0 ] || complain "no slack in $signoff"
  [ "${unrouted:-1}" = 0 ] || complain "$unrouted unrouted nets"

  violations=$(grep -c '^violation type:' "$drc")
  [ "$violations" = 0 ] || complain "$violations router DRC violations"

  commit=$(cat "$run/commit" 2>/dev/null) || complain "no $run/commit"
  elapsed=$(cat "$run/elapsed" 2>/dev/null) || complain "no $run/elapsed"

  echo "$design at ${commit:-?}: $cells cells, area $area um^2, utilization $utilization%," \
    "$violations DRC violations, $unrouted unrouted nets, ${elapsed:-?} s"
  printf '  %-10s %-6s %10s %10s\n' clock corner setup hold
  for clock in "${clocks[@]}"; do
    for corner in slow fast; do
      key="$clock $corner"
      for value in "${setup[$key]:-}" "${hold[$key]:-}"; do
        if [ -z "$value" ]; then
          complain "no $corner slack for $clock"
        elif [[ $value == -* ]]; then
          complain "negative slack $value ns on $clock at the $corner corner"
        fi
      done
      printf '  %-10s %-6s %10s %10s\n' "$clock" "$corner" "${setup[$key]:-?}" "${hold[$key]:-?}"
    done
  done
  unset setup hold

  tap_check "$design" "$signoff" "pnr: $run: " || fail=1
done

exit $fail
