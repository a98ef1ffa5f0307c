#!/usr/bin/env bash
# Run a list of tests in parallel and summarize
# Usage: dv/run_tests.sh LIST_FILE LOG_DIR JOBS
#        dv/run_tests.sh --summary LIST_FILE LOG_DIR
# Each line of LIST_FILE is "name command...". A test passes when its command exits 0 and its
# log holds the line "PASS <something>". Tests named in dv/known_failing.txt are reported but
# do not fail the run. With --summary nothing is run, and the results already in LOG_DIR of
# the tests in LIST_FILE are summarized. Every test writes its coverage data to
# LOG_DIR/<name>.dat for make coverage.
set -u
run=1
if [ "${1:-}" = --summary ]; then
  run=0
  shift
fi
list=$1
logs=$2
jobs=${3:-4}
mkdir -p "$logs"
known=dv/known_failing.txt
mapfile -t names < <(grep -v -e '^\s*#' -e '^\s*$' "$list" | cut -d' ' -f1)

run_one() {
  local name=$1
  shift
  local log=$logs/$name.log
  local data=$logs/$name.dat
  local start=$SECONDS

  # Remove the data of an earlier run, because a test that stops early writes none
  rm -f "$data"

  # The wall-clock limit only catches a hung run. The testbench's cycle watchdog judges progress,
  # and gbn_1e3 takes over 12 minutes with coverage on a loaded machine.
  if timeout "${TEST_TIMEOUT:-1800}" bash -c "$* +verilator+coverage+file+$data" >"$log" 2>&1 &&
    grep -q '^PASS ' "$log"; then
    echo "$name PASS $((SECONDS - start))s" >"$logs/$name.status"
  else
    echo "$name FAIL $((SECONDS - start))s" >"$logs/$name.status"
  fi
  cat "$logs/$name.status"
}
export -f run_one
export logs

# Run the tests of the list
if [ $run = 1 ]; then
  for name in "${names[@]}"; do
    rm -f "$logs/$name.status"
  done
  grep -v '^\s*#' "$list" | grep -v '^\s*$' |
    xargs -P "$jobs" -I{} bash -c 'run_one {}'
fi

# Summarize every test of the list
passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  status=$logs/$name.status
  if [ ! -f "$status" ]; then
    failed=$((failed + 1))
    echo "FAILED: $name reported no result"
    continue
  fi
  read -r _ result _ <"$status"
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q "^$name\b" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known failure: $name (see dv/known_failing.txt), log $logs/$name.log"
  else
    failed=$((failed + 1))
    echo "FAILED: $name, log $logs/$name.log"
    tail -n 5 "$logs/$name.log" | sed 's/^/    /'
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
