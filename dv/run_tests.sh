#!/usr/bin/env bash
# Run a list of tests in parallel and summarize
# Usage: dv/run_tests.sh LIST_FILE LOG_DIR JOBS
# Each line of LIST_FILE is "name command...". A test passes when its command exits 0 and its
# log holds the line "PASS <something>". Tests named in dv/known_failing.txt are reported but
# do not fail the run.
set -u
list=$1
logs=$2
jobs=${3:-4}
mkdir -p "$logs"
known=dv/known_failing.txt

run_one() {
  local name=$1
  shift
  local log=$logs/$name.log
  local start=$SECONDS
  if timeout "${TEST_TIMEOUT:-900}" bash -c "$*" >"$log" 2>&1 && grep -q '^PASS ' "$log"; then
    echo "$name PASS $((SECONDS - start))s" >"$logs/$name.status"
  else
    echo "$name FAIL $((SECONDS - start))s" >"$logs/$name.status"
  fi
  cat "$logs/$name.status"
}
export -f run_one
export logs

rm -f "$logs"/*.status
grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
known_failed=0
for status in "$logs"/*.status; do
  read -r name result _ <"$status"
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
total=$(grep -cv -e '^\s*#' -e '^\s*$' "$list")
if [ $((passed + failed + known_failed)) -ne "$total" ]; then
  echo "only $((passed + failed + known_failed)) of $total tests reported a result"
  failed=$((failed + total - passed - failed - known_failed))
fi
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
