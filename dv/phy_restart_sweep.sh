#!/usr/bin/env bash
# Lane adapter peer restart sweep
# Usage: dv/phy_restart_sweep.sh BUILD_DIR LOG_DIR JOBS
# Runs the lane adapter test once per point of the grid of channel delays and restart gaps
# below and passes only if every run passes.
set -u
build=$1
logs=$2
jobs=${3:-4}
delays0=(0 10 29 60 100)
delays1=(5 38 80)
gaps=(2 10 30 70)
binary=$build/unit_phy_adapt/Vtb_phy_adapt
[ -x "$binary" ] || { echo "restart sweep: $binary missing"; exit 1; }
mkdir -p "$logs"

# Run one point and print its verdict
point() {
  local d0=$1 d1=$2 gap=$3
  local log=$logs/restart_${d0}_${d1}_${gap}.log
  (cd "$logs" && timeout 300 "$binary" +verilator+rand+reset+2 +verilator+seed+1 \
    +vectors="$vectors" +restart_delay0="$d0" +restart_delay1="$d1" +restart_gap="$gap" \
    +verilator+coverage+file+/dev/null) >"$log" 2>&1
  local rc=$?
  local stale
  stale=$(grep -o '[0-9]* cycles locked on stale TS2' "$log" | cut -d' ' -f1)
  if [ $rc -eq 0 ] && grep -q '^PASS tb_phy_adapt' "$log"; then
    echo "restart sweep: delays $d0 $d1 gap $gap PASS, ${stale:-?} cycles on stale TS2"
  else
    echo "restart sweep: delays $d0 $d1 gap $gap FAIL: $(grep -m1 -E '%Fatal|%Error' "$log")"
  fi
}
export -f point
export binary logs
vectors=$(cd "$build/unit_phy_adapt/vectors" && pwd)
binary=$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary")
export vectors binary

for d0 in "${delays0[@]}"; do
  for d1 in "${delays1[@]}"; do
    for gap in "${gaps[@]}"; do
      echo "$d0 $d1 $gap"
    done
  done
done | xargs -P "$jobs" -L1 bash -c 'point "$@"' _ | tee "$logs/summary.txt"

total=$(wc -l <"$logs/summary.txt")
passed=$(grep -c ' PASS' "$logs/summary.txt")
echo "restart sweep: $passed of $total points passed"
[ "$total" -eq $((${#delays0[@]} * ${#delays1[@]} * ${#gaps[@]})) ] && [ "$passed" -eq "$total" ]
