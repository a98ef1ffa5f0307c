#!/usr/bin/env bash
# Mutant equivalence check with eqy
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
id=${1:?usage: dv/mutants/equiv.sh ID [DEPTH]}
depth=${2:-8}
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "$row" ] || { echo "equiv.sh: no row $id"; exit 1; }
unit=$(cut -f3 <<<"$row")
file=$(cut -f4 <<<"$row")
top=$(basename "$file" .sv)
dir=${EQUIV_DIR:-$root/build/mutants/eqy_$id}

# Copy the RTL and plant the mutant in the copy
rm -rf "$dir"
mkdir -p "$dir/gate"
cp -r rtl "$dir/gate/"
python3 dv/mutants/draw.py apply "$id" "$dir/gate"

# Read every RTL file of the unit's test, package first. The RAM wrapper is
# left as a black box on both sides, since no mutant is planted in it.
mapfile -t sources < <(grep '^rtl/' "dv/unit/$unit/files.f")
gold=$(printf "$root/%s " "${sources[@]}")
gate=$(printf "$dir/gate/%s " "${sources[@]}")
cat >"$dir/$id.eqy" <<EOF
[gold]
read_slang -D SYNTHESIS --blackboxed-module lmg_ram_1p $gold --top $top
prep -top $top
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --blackboxed-module lmg_ram_1p $gate --top $top
prep -top $top
memory_map
opt_clean

[strategy sby]
use sby
depth $depth
engine smtbmc bitwuzla
EOF

# Prove the copy equivalent to the product
echo "equiv: $id, $top, depth $depth"
cd "$dir"
if TMPDIR=/tmp eqy -j "${EQY_JOBS:-$(nproc)}" -f "$id.eqy" >eqy.log 2>&1; then
  grep -E 'proved designs equivalent|DONE' eqy.log | tail -n 2
  echo "EQUIVALENT $id"
else
  grep -E 'Failed|failed|DONE|ERROR' eqy.log | tail -n 5
  echo "NOT PROVED $id"
  exit 1
fi
