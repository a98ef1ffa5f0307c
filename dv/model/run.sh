#!/usr/bin/env bash
# Protocol model checks
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/model"
mkdir -p "$out"

if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL rumur not found (apt-get install rumur)"
  exit 1
fi

# model name and its rumur options
models=(
  "link --value-type int16_t"
  "pipe --value-type int16_t --deadlock-detection stuck"
)

status=0
for entry in "${models[@]}"; do
  read -r name options <<<"$entry"
  echo "== $name: generating verifier"
  # shellcheck disable=SC2086
  if ! rumur $options --output "$out/$name.c" "$root/dv/model/$name.m"; then
    echo "FAIL $name: rumur"
    status=1
    continue
  fi

  echo "== $name: compiling"
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "FAIL $name: cc"
    status=1
    continue
  fi

  echo "== $name: checking"
  start=$(date +%s)
  "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  grep -E '^[[:space:]]+cover ' "$out/$name.log"
  states=$(grep -E '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS $name: $states (wall ${seconds} s)"
  else
    grep -A 3 'error trace for the error' "$out/$name.log" | head -n 4
    echo "FAIL $name: exit $rc, ${states:-no state count} (wall ${seconds} s), log $out/$name.log"
    status=1
  fi
done

exit $status
