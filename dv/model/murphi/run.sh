#!/usr/bin/env bash
# builds and runs the Murphi models; fails on an error or a run past five minutes
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_BUILD:-build/murphi}
mkdir -p "$out"
status=0

# name, model, rumur flags, constant overrides (NAME=VALUE ...)
run() {
  local name=$1 model=$2 flags=$3
  shift 3
  local src=$out/$name.m
  cp "$here/$model" "$src"
  for kv in "$@"; do
    sed -i "s/^  ${kv%%=*}: [0-9]*;/  ${kv%%=*}: ${kv#*=};/" "$src"
  done
  # shellcheck disable=SC2086
  if ! rumur $flags "$src" -o "$out/$name.c" >"$out/$name.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$out/$name.log" 2>&1; then
    echo "FAIL $name (build, see $out/$name.log)"
    status=1
    return
  fi
  local start=$SECONDS
  timeout 300 "$out/$name" >"$out/$name.out" 2>&1
  local rc=$?
  local states
  states=$(grep -A2 'State Space Explored' "$out/$name.out" | grep -o '[0-9]* states' | head -n 1)
  if [ $rc -eq 0 ] && grep -q 'No error found' "$out/$name.out"; then
    echo "PASS $name (${states:-? states}, $((SECONDS - start)) s)"
  else
    echo "FAIL $name (rc=$rc, see $out/$name.out)"
    grep -m 3 -E 'Assertion failed|Invariant|error' "$out/$name.out"
    status=1
  fi
}

run exchange vp_exchange.m "--bound 38"
run exchange_small vp_exchange.m "" SEQ_N=6 SEQ_HALF=2 DSEQ_N=3 FAULT_MAX=1 \
  RESTART_MAX=0 ECH_MAX=1 EP_N=2
run assembler vp_assembler.m "--bound 26"

exit $status
