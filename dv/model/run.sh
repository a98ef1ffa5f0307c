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

# Configuration name, model file, constant override (- for none) and rumur options. The stall
# configuration lets the in-order stage refuse a flit in any cycle, as the security build and
# engine mode do.
models=(
  "link link - --value-type int16_t"
  "pipe pipe - --value-type int16_t --deadlock-detection stuck"
  "pipe_stall pipe STALL=1 --value-type int16_t --deadlock-detection stuck"
)

status=0
total_start=$(date +%s)
for entry in "${models[@]}"; do
  read -r name source setting options <<<"$entry"
  model="$root/dv/model/$source.m"

  # Write the configuration's copy of the model with its constant set
  if [ "$setting" != "-" ]; then
    key=${setting%%=*}
    value=${setting#*=}
    model="$out/$name.m"
    sed -E "s/^(  $key: )[0-9]+;/\\1$value;/" "$root/dv/model/$source.m" >"$model"
    if ! grep -qE "^  $key: $value;" "$model"; then
      echo "FAIL $name: constant $key not found in $source.m"
      status=1
      continue
    fi
  fi

  echo "== $name: generating verifier"
  # shellcheck disable=SC2086
  if ! rumur $options --output "$out/$name.c" "$model"; then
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

echo "== all models: wall $(($(date +%s) - total_start)) s"
exit $status
