# Sourced by run_synth.sh and pnr_report.sh.
# usage: tap_check DESIGN FILE PREFIX
# Checks the tap and sfd lines of syn/tap_figures.tcl in FILE against the
# budgets of Architecture, Alignment budget, prints them as a table and
# returns 1 when a figure is missing or out of its budget.

# tap skew at one corner, its change between the corners, and the margin of
# the SFD capture choice, in ns
tap_skew_max=0.5
tap_change_max=0.050
sfd_margin=3.3

tap_check() {
  local design=$1 file=$2 prefix=$3
  local ok=0 line key corner tap side value skew change limit bound
  local -A data_of=() clock_of=() port_of=() sfd=()
  local number='-?[0-9]+\.[0-9]+'

  while read -r line; do
    if [[ $line =~ ^tap\ (slow|fast)\ (ref|rx|ext)\ ([^ ]+)\ ($number)\ ($number)$ ]]; then
      key="${BASH_REMATCH[2]} ${BASH_REMATCH[1]}"
      port_of[$key]=${BASH_REMATCH[3]}
      data_of[$key]=${BASH_REMATCH[4]}
      clock_of[$key]=${BASH_REMATCH[5]}
    elif [[ $line =~ ^tap\ (slow|fast)\ (ref|rx|ext)\ none$ ]]; then
      echo "${prefix}no timed path to the ${BASH_REMATCH[2]} sampler at the ${BASH_REMATCH[1]} corner"
      ok=1
    elif [[ $line =~ ^sfd\ (slow|fast)\ (late|early)\ ($number)$ ]]; then
      sfd["${BASH_REMATCH[2]} ${BASH_REMATCH[1]}"]=${BASH_REMATCH[3]}
    elif [[ $line =~ ^sfd\ (slow|fast)\ (late|early)\ none$ ]]; then
      echo "${prefix}no timed path to the SFD capture flops at the ${BASH_REMATCH[1]} corner"
      ok=1
    elif [[ $line =~ ^(tap|sfd)\  ]]; then
      echo "${prefix}unparsed line in $file: '$line'"
      ok=1
    fi
  done < <(grep -E '^(tap|sfd) ' "$file")

  # the units that contain the samplers or the SFD count
  local taps='' has_sfd=0
  case $design in
    vp_top) taps='ref rx ext' has_sfd=1 ;;
    vp_dmtd) taps='ref rx ext' ;;
    vp_mac) has_sfd=1 ;;
  esac
  for tap in ref rx ext; do
    for corner in slow fast; do
      if [[ " $taps " == *" $tap "* ]] && [ -z "${data_of[$tap $corner]:-}" ]; then
        echo "${prefix}no $tap sampler tap at the $corner corner"
        ok=1
      elif [[ " $taps " != *" $tap "* ]] && [ -n "${data_of[$tap $corner]:-}" ]; then
        echo "${prefix}a $tap sampler tap in $design, which should have none"
        ok=1
      fi
    done
  done

  if [ -n "$taps" ] && [ -n "${data_of[ref slow]:-}" ] && [ -n "${data_of[ref fast]:-}" ]; then
    printf '  %-4s %-6s %-14s %8s %8s %8s\n' tap corner port data clock skew
    for tap in $taps; do
      local skews=()
      for corner in slow fast; do
        key="$tap $corner"
        [ -n "${data_of[$key]:-}" ] || continue
        skew=$(awk -v d="${data_of[$key]}" -v c="${clock_of[$key]}" \
          -v rd="${data_of[ref $corner]}" -v rc="${clock_of[ref $corner]}" \
          'BEGIN { printf "%.3f", (d - c) - (rd - rc) }')
        skews+=("$skew")
        printf '  %-4s %-6s %-14s %8s %8s %8s\n' "$tap" "$corner" "${port_of[$key]}" \
          "${data_of[$key]}" "${clock_of[$key]}" \
          "$([ "$tap" = ref ] && echo - || echo "$skew")"
        if [ "$tap" != ref ] && awk -v s="$skew" -v m="$tap_skew_max" \
          'BEGIN { exit !(s > m || -s > m) }'; then
          echo "${prefix}$tap tap minus ref tap is $skew ns at the $corner corner, over the $tap_skew_max ns budget"
          ok=1
        fi
      done
      if [ "$tap" != ref ] && [ ${#skews[@]} = 2 ]; then
        change=$(awk -v s="${skews[0]}" -v f="${skews[1]}" 'BEGIN { printf "%.3f", s - f }')
        echo "  $tap tap minus ref tap changes by $change ns from the slow to the fast corner"
        if awk -v c="$change" -v m="$tap_change_max" 'BEGIN { exit !(c > m || -c > m) }'; then
          echo "${prefix}$tap tap minus ref tap changes by $change ns between the corners, over the $tap_change_max ns budget"
          ok=1
        fi
      fi
    done
  fi

  if [ "$has_sfd" = 1 ]; then
    limit=$(awk -v m="$sfd_margin" -v s="$tap_skew_max" 'BEGIN { printf "%.3f", m - s }')
    for corner in slow fast; do
      for side in late early; do
        value=${sfd[$side $corner]:-}
        if [ -z "$value" ]; then
          echo "${prefix}no $side SFD capture figure at the $corner corner"
          ok=1
          continue
        fi
        bound=$([ "$side" = late ] && echo "$limit" || echo "-$limit")
        echo "  SFD capture, $corner corner, $side: $value ns against $bound ns"
        if [ "$side" = late ] && awk -v v="$value" -v l="$limit" 'BEGIN { exit !(v > l) }'; then
          echo "${prefix}SFD capture late figure $value ns at the $corner corner, over $limit ns"
          ok=1
        elif [ "$side" = early ] && awk -v v="$value" -v l="$limit" 'BEGIN { exit !(v < -l) }'; then
          echo "${prefix}SFD capture early figure $value ns at the $corner corner, under -$limit ns"
          ok=1
        fi
      done
    done
  elif [ ${#sfd[@]} -gt 0 ]; then
    echo "${prefix}SFD capture figures in $design, which should have none"
    ok=1
  fi
  return $ok
}
