#!/usr/bin/env bash
# usage: dv/formal/run_formal.sh [--list | --task | --report] [PROOF[:TASK]...]
# runs every task of every dv/formal/*/*.sby with sby into
# build/formal/PROOF/TASK, VP_FORMAL_JOBS at a time and each within
# VP_FORMAL_TIMEOUT seconds. A task passes only when sby leaves a status file
# that reads PASS. Tasks named in dv/formal/known_failures are reported as
# XFAIL when they fail and do not fail the run.
# --list prints the selected tasks, --task runs them without the report and
# --report only reports them, so dv/run_all can run the tasks from its pool.
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

step=all
case "${1:-}" in
  --list | --task | --report)
    step=${1#--}
    shift
    ;;
esac

jobs=${VP_FORMAL_JOBS:-2}
limit=${VP_FORMAL_TIMEOUT:-1800}
known=dv/formal/known_failures
out=build/formal
mkdir -p "$out"

if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL formal: sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi

# value of KEY in section SECTION of an sby file for TASK
option() {
  local file=$1 section=$2 key=$3 task=$4
  awk -v sec="[$section]" -v key="$key" -v task="$task" '
    /^\[/ { in_sec = ($0 == sec); next }
    !in_sec || /^[ \t]*$/ || /^#/ { next }
    {
      line = $0
      if (match(line, /^[~a-zA-Z0-9_ ]+:[ \t]*/)) {
        tags = substr(line, 1, RLENGTH)
        sub(/:[ \t]*$/, "", tags)
        line = substr(line, RLENGTH + 1)
        n = split(tags, list, " ")
        hit = 0
        for (i = 1; i <= n; i++) {
          if (list[i] == task) hit = 1
          if (list[i] == "~" task) { hit = 0; break }
          if (substr(list[i], 1, 1) == "~" && list[i] != "~" task) hit = 1
        }
        if (!hit) next
      }
      if (key == "") { print line; exit }
      split(line, word, " ")
      if (word[1] == key) { print word[2]; exit }
    }' "$file"
}

tasks_of() {
  awk '/^\[/ { in_sec = ($0 == "[tasks]"); next } in_sec && NF { print $1 }' "$1"
}

run_one() {
  local proof=$1 task=$2 file=$3
  local dir=$out/$proof/$task
  local start rc cpu TIMEFORMAT='%U %S'
  rm -rf "$dir" "$out/$proof/$task.rc"
  mkdir -p "$out/$proof"
  start=$(date +%s)
  # sby reads the [files] paths from the folder it runs in
  cpu=$({ time (cd "$(dirname "$file")" &&
    timeout --kill-after=10 "$limit" sby -f -d "$root/$dir" "$(basename "$file")" "$task" \
      >"$root/$out/$proof/$task.log" 2>&1); } 2>&1)
  rc=$?
  echo "$rc $(( $(date +%s) - start )) $(echo "$cpu" | awk 'END { printf "%d", $1 + $2 + 0.5 }')" \
    >"$out/$proof/$task.rc"
}

selected=("$@")
wanted() {
  local name=$1 proof=${1%%:*}
  [ ${#selected[@]} -eq 0 ] && return 0
  printf '%s\n' "${selected[@]}" | grep -qx -e "$name" -e "$proof"
}

names=()
for file in dv/formal/*/*.sby; do
  proof=$(basename "$(dirname "$file")")
  for task in $(tasks_of "$file"); do
    wanted "$proof:$task" || continue
    names+=("$proof:$task:$file")
  done
done

case $step in
  list)
    for entry in "${names[@]}"; do echo "${entry%:*}"; done
    exit 0
    ;;
  all | task)
    for entry in "${names[@]}"; do
      proof=${entry%%:*}
      rest=${entry#*:}
      while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
      run_one "$proof" "${rest%%:*}" "${rest#*:}" &
    done
    wait
    [ "$step" = task ] && exit 0
    ;;
esac

passed=0
failed=0
xfail=0
for entry in "${names[@]}"; do
  proof=${entry%%:*}
  rest=${entry#*:}
  task=${rest%%:*}
  file=${rest#*:}
  dir=$out/$proof/$task
  rc=missing
  secs=0
  [ -f "$out/$proof/$task.rc" ] && read -r rc secs _ <"$out/$proof/$task.rc"

  mode=$(option "$file" options mode "$task")
  depth=$(option "$file" options depth "$task")
  engine=$(option "$file" engines "" "$task")
  case "$mode" in
    prove)
      case "$engine" in
        *pdr*) reach="unbounded (pdr)" ;;
        *) reach="unbounded (k-induction, k=${depth:-20})" ;;
      esac ;;
    bmc) reach="bounded, depth ${depth:-20}" ;;
    cover) reach="cover, depth ${depth:-20}" ;;
    *) reach="mode ${mode:-unknown}" ;;
  esac

  status=missing
  if [ "$rc" = missing ]; then
    status="not run"
  elif [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    status=TIMEOUT
  elif [ -f "$dir/status" ]; then
    read -r status _ <"$dir/status" || status=unparsed
    case "$status" in
      PASS|FAIL|UNKNOWN|ERROR|TIMEOUT) ;;
      *) status="unparsed($status)" ;;
    esac
  fi

  verdict=FAIL
  [ "$status" = PASS ] && [ "$rc" = 0 ] && verdict=PASS
  # only a counterexample counts as the known failure, never an error
  if [ "$status" = FAIL ] && [ -f "$known" ] && grep -qx "$proof:$task" "$known"; then
    verdict=XFAIL
  fi

  printf '%-5s %-26s %-22s %-8s %-34s %4s s\n' "$verdict" "$proof:$task" "$engine" \
    "$status" "$reach" "$secs"
  case "$verdict" in
    PASS) passed=$((passed + 1)) ;;
    XFAIL) xfail=$((xfail + 1)) ;;
    *)
      failed=$((failed + 1))
      echo "      see $out/$proof/$task.log"
      ;;
  esac
done

if [ ${#names[@]} -eq 0 ]; then
  echo "FAIL formal: no proof found"
  failed=1
fi
echo "$passed passed, $failed failed, $xfail xfail"
[ "$failed" -eq 0 ]
