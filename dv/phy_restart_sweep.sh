#!/usr/bin/env bash
# Lane adapter peer restart sweep
# Usage: dv/phy_restart_sweep.sh BUILD_DIR LOG_DIR JOBS
# Runs the lane adapter test once per point of the grids below and passes only if every run
# passes. The first grid restarts the peer once over channel delays and restart gaps, the
# second restarts it two and three times within one round trip over the long channels.
set -u
build=$1
logs=$2
jobs=${3:-4}
delays0=(0 10 29 60 100)
delays1=(5 38 80)
gaps=(2 10 30 70)
multi_delays0=(60 100)
multi_delays1=(38 80)
multi_gaps=(2 10 30)
multi_restarts=(2 3)
binary=$build/unit_phy_adapt/Vtb_phy_adapt
[ -x "$binary" ] || { echo "restart sweep: $binary missing"; exit 1; }
mkdir -p "$logs"

# Run one point and print its verdict
point() {
  local d0=$1 d1=$2 gap=$3 restarts=$4
  local name=restart_${d0}_${d1}_${gap}
  [ "$restarts" -eq 1 ] || name=restart${restarts}_${d0}_${d1}_${gap}
  local log=$logs/$name.log
  (cd "$logs" && timeout 300 "$binary" +verilator+rand+reset+2 +verilator+seed+1 \
    +vectors="$vectors" +restart_delay0="$d0" +restart_delay1="$d1" +restart_gap="$gap" \
    +restarts="$restarts" +verilator+coverage+file+/dev/null) >"$log" 2>&1
  local rc=$?
  local stale alias span echo
  stale=$(grep -o '[0-9]* cycles locked on stale TS2' "$log" | cut -d' ' -f1)
  alias=$(grep -o '[0-9]* of them with the latest parity' "$log" | cut -d' ' -f1)
  span=$(grep -o 'side 1 within [0-9]* cycles' "$log" | cut -d' ' -f4)
  echo=$(grep -o 'echo delay up to [0-9]* and [0-9]*' "$log" | cut -d' ' -f5,7 | tr ' ' /)
  if [ $rc -eq 0 ] && grep -q '^PASS tb_phy_adapt' "$log"; then
    echo "restart sweep: delays $d0 $d1 gap $gap restarts $restarts PASS, within ${span:-?} cycles," \
      "${stale:-?} cycles on stale TS2, ${alias:-?} with the latest parity," \
      "echo delay ${echo:-?} cycles"
  else
    echo "restart sweep: delays $d0 $d1 gap $gap restarts $restarts FAIL:" \
      "$(grep -m1 -E '%Fatal|%Error' "$log")"
  fi
}
export -f point
export binary logs
vectors=$(cd "$build/unit_phy_adapt/vectors" && pwd)
binary=$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary")
export vectors binary

# List the points of both grids
points() {
  for d0 in "${delays0[@]}"; do
    for d1 in "${delays1[@]}"; do
      for gap in "${gaps[@]}"; do
        echo "$d0 $d1 $gap 1"
      done
    done
  done
  for restarts in "${multi_restarts[@]}"; do
    for d0 in "${multi_delays0[@]}"; do
      for d1 in "${multi_delays1[@]}"; do
        for gap in "${multi_gaps[@]}"; do
          echo "$d0 $d1 $gap $restarts"
        done
      done
    done
  done
}

expected=$((${#delays0[@]} * ${#delays1[@]} * ${#gaps[@]} + ${#multi_restarts[@]} * \
  ${#multi_delays0[@]} * ${#multi_delays1[@]} * ${#multi_gaps[@]}))
echo "restart sweep: $expected points, $jobs in parallel"
points | xargs -P "$jobs" -L1 bash -c 'point "$@"' _ | tee "$logs/summary.txt"

total=$(wc -l <"$logs/summary.txt")
passed=$(grep -c ' PASS' "$logs/summary.txt")
echo "restart sweep: $passed of $total points passed"
[ "$total" -eq "$expected" ] && [ "$passed" -eq "$total" ]
