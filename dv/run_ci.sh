#!/usr/bin/env bash
# Staged CI run
# The security build's testbench is the longest build, so it starts first and the other stages
# run beside it.
set -u
cd "$(dirname "$0")/.."
logs=build/ci
jobs=${JOBS:-$(nproc)}
half=$(((jobs + 1) / 2))
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.time "$logs"/memory.* build/tests_*.list
start_all=$SECONDS

# Processor seconds from the children line of the times builtin (for example 12m3.5s 0m4.2s)
cpu_seconds() {
  local total=0 value minutes seconds
  for value in "$@"; do
    minutes=${value%%m*}
    seconds=${value#*m}
    seconds=${seconds%s}
    total=$(awk -v t="$total" -v m="$minutes" -v s="$seconds" 'BEGIN { printf "%d", t + m * 60 + s }')
  done
  echo "$total"
}

# Run one stage into its log and record its exit code and time
stage() {
  local name=$1
  shift
  local start=$SECONDS
  echo "ci: $name started"
  local rc cpu
  cpu=$(
    "$@" >"$logs/$name.log" 2>&1
    rc=$?
    times
    exit $rc
  )
  rc=$?
  cpu=$(tail -n 1 <<<"$cpu")
  echo "$name $rc $((SECONDS - start)) $(cpu_seconds $cpu)" >"$logs/$name.time"
  echo "ci: $name ended with exit code $rc after $((SECONDS - start)) s"
  return $rc
}

# Sample the memory of every process of this run, to know how close the stages come to 24 GB.
# The sampler runs outside the job table, so that wait never waits for it, and ends with the run.
memory_sampler() {
  local parent=$1 peak=0 now
  while kill -0 "$parent" 2>/dev/null; do
    now=$(ps -e -o pid=,ppid=,rss= | awk -v root="$parent" '
      { parent[$1] = $2; rss[$1] = $3 }
      END {
        for (pid in parent) {
          p = pid
          while (p != "" && p != root && p != 1 && p != 0) p = parent[p]
          if (p == root) total += rss[pid]
        }
        printf "%d", total / 1024
      }')
    echo "$((SECONDS - start_all)) $now" >>"$logs/memory.log"
    if [ "$now" -gt "$peak" ]; then
      peak=$now
      echo "$peak" >"$logs/memory.peak"
    fi
    sleep 5
  done
}
(memory_sampler $$ &)

# Security build, then its tests
(
  stage build-sec make top-bin-sec TOP_JOBS="$half" &&
    stage test-sec make test-run TEST_UNITS= TEST_BUILDS=sec TEST_LIST=build/tests_sec.list \
      JOBS="$half"
) &

# Lint, the proofs and the elaboration of every build, beside the testbench builds. The
# security build's elaboration waits for the other two and for the end of the security
# testbench's Verilator front end, because the large processes together come close to 24 GB.
stage lint make -k -j3 lint &
stage formal make formal JOBS=2 &
(
  stage elab make -k -j2 elab-default elab-link
  until [ -f build/top_sec/.verilated ] || [ -f "$logs/build-sec.time" ]; do
    sleep 5
  done
  stage elab-sec make elab-sec
) &

# Unit and top-level testbenches
stage build-units make -k -j"$jobs" unit-bins
stage build-top make -k top-bin-default top-bin-link TOP_JOBS="$half"

# Tests of the unit, link and default builds beside the mutants
stage test-main make test-run TEST_BUILDS="link default" TEST_LIST=build/tests_main.list \
  JOBS="$half" &
stage mutants make mutants JOBS="$half"
wait

# Coverage of the whole test list, from the data the tests wrote
cat build/tests_main.list build/tests_sec.list >build/tests.list 2>/dev/null
stage coverage make coverage

# Logs of every stage, test results last
for name in build-sec lint formal elab build-units build-top elab-sec mutants test-main test-sec coverage; do
  echo "==== $name"
  if [ -f "$logs/$name.time" ] && [ "$(cut -d' ' -f2 "$logs/$name.time")" = 0 ]; then
    grep -E '^(ci|lint|formal|coverage|elab|build|top|unit_|mutants|M[0-9]+|baseline|FAIL|PASS|KNOWN|known|FAILED|[0-9]+ (passed|killed))' \
      "$logs/$name.log" || true
  else
    tail -n 60 "$logs/$name.log" 2>/dev/null || echo "no log"
  fi
done

# Time of each stage
status=0
echo "==== stage times"
cpu_all=0
for name in build-sec lint formal elab build-units build-top test-main mutants test-sec elab-sec \
  coverage; do
  if [ -f "$logs/$name.time" ]; then
    read -r _ rc seconds cpu <"$logs/$name.time"
  else
    rc=missing seconds=0 cpu=0
  fi
  printf 'ci: %-12s %5d s  %6d CPU-s  exit %s\n' "$name" "$seconds" "$cpu" "$rc"
  cpu_all=$((cpu_all + cpu))
  [ "$rc" = 0 ] || status=1
done
echo "ci: whole run $((SECONDS - start_all)) s on $jobs jobs, $cpu_all CPU-s"
echo "ci: peak resident memory of the run $(cat "$logs/memory.peak" 2>/dev/null || echo unknown) MB," \
  "sampled every 5 s (build/ci/memory.log)"

# One summary line over every test
dv/run_tests.sh --summary build/tests.list build/logs || status=1
exit $status
