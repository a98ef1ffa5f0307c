#!/usr/bin/env bash
# Run every SymbiYosys proof and summarize
# Usage: dv/formal/run.sh OUT_DIR JOBS
# A proof passes only when sby exits 0 and its status file reads PASS, or for a proof split into
# tasks, the status file of every task. A missing tool, an
# undecided proof or a time-out fails the run, except for a proof listed as formal_<name> in
# dv/known_failing.txt, which still runs, under a shorter time-out, and is reported as known.
set -u
cd "$(dirname "$0")/../.."
out=$1
jobs=${2:-2}
mkdir -p "$out"
export TMPDIR=/tmp
mapfile -t proofs < <(ls dv/formal/*.sby 2>/dev/null | sort)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proof found in dv/formal"
  exit 1
fi
if ! command -v sby >/dev/null; then
  echo "formal: sby is not installed"
  exit 1
fi

# Run one proof in a fresh folder
prove() {
  local file=$1
  local name
  name=$(basename "$file" .sby)
  local dir=$out/$name
  local start=$SECONDS
  rm -rf "$dir"
  local verdict limit=${FORMAL_TIMEOUT:-600}
  if grep -q "^formal_$name\b" dv/known_failing.txt; then
    limit=${FORMAL_KNOWN_TIMEOUT:-120}
  fi
  local tasks
  mapfile -t tasks < <(sby --dumptasks "$file" 2>/dev/null)
  verdict=FAIL
  if [ ${#tasks[@]} -eq 0 ]; then
    if timeout "$limit" sby -f "$file" -d "$dir" >"$out/$name.log" 2>&1 &&
      [ "$(cut -d' ' -f1 "$dir/status" 2>/dev/null)" = PASS ]; then
      verdict=PASS
    fi
  else
    # Run every task, each in its own folder, and pass only if each one reads PASS
    mkdir -p "$dir"
    if timeout "$limit" sby -f "$file" --prefix "$dir/task" -j "$jobs" >"$out/$name.log" 2>&1; then
      verdict=PASS
      local task
      for task in "${tasks[@]}"; do
        if [ "$(cut -d' ' -f1 "$dir/task_$task/status" 2>/dev/null)" != PASS ]; then
          verdict=FAIL
          echo "formal: $name task $task did not pass"
        fi
      done
    fi
  fi
  echo "$name $verdict $((SECONDS - start))s" >"$out/$name.result"
  echo "formal: $name $verdict after $((SECONDS - start)) s"
}
export -f prove
export out jobs

echo "formal: ${#proofs[@]} proofs, $jobs in parallel"
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove {}'

# Summarize every proof
passed=0
failed=0
known=0
for file in "${proofs[@]}"; do
  name=$(basename "$file" .sby)
  if [ "$(cut -d' ' -f2 "$out/$name.result" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q "^formal_$name\b" dv/known_failing.txt; then
    known=$((known + 1))
    echo "KNOWN: $name is listed in dv/known_failing.txt, log $out/$name.log"
  else
    failed=$((failed + 1))
    echo "FAILED: $name, log $out/$name.log"
    tail -n 8 "$out/$name.log" 2>/dev/null | sed 's/^/    /'
  fi
done
echo "formal: $passed passed, $failed failed, $known known failures"
[ "$failed" -eq 0 ]
