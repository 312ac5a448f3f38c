#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
row=$(grep -v '^#' dv/mutants/table.tsv | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "prove.sh: no row $id" >&2; exit 2; }
IFS=$'\t' read -r _ file line old new _ <<< "$row"
[ "$(sed -n "${line}p" "$file")" = "$old" ] || { echo "prove.sh: $id: line gone" >&2; exit 2; }

dir=build/mutants/prove/$id
rm -rf "$dir"
mkdir -p "$dir"
NEW_TEXT=$new awk -v n="$line" 'FNR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
  "$file" > "$dir/gate.v"

top=$(basename "$file" .v)
list=$(grep -l -x -F "$file" rtl/units/*.f | head -n 1)
others=$(grep -v -x -F "$file" "$list" | sed "s|^|$PWD/|" | tr '\n' ' ')
lib="$PWD/rtl/lib/rrm_fifo.v $PWD/rtl/lib/rrm_rr_arb.v $PWD/rtl/lib/rrm_skid.v"
# The RAM wrapper is a black box on both sides, because only its ports can differ.
read_ram="read_verilog -sv -lib $PWD/rtl/lib/rrm_ram_1r1w.v"
# The unit's other modules and the library sit below the mutated module and are the same on
# both sides, so they are black boxes too. This keeps each proof to the mutated module's own logic.
read_sub="read_verilog -sv -lib -I$PWD/rtl/include $lib $others"
read_rtl="read_verilog -sv -I$PWD/rtl/include"

nomatch=$(grep -oP '^\s*wire\b.*?\K[A-Za-z_][A-Za-z0-9_]*(?=\s*(\[[^]]*\])?\s*[;=])' "$file" | sort -u |
  while read -r name; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$name" "$name"; done)

cat > "$dir/$id.eqy" <<CONFIG
[gold]
$read_ram
$read_sub
$read_rtl $PWD/$file
prep -top $top
memory_map

[gate]
$read_ram
$read_sub
$read_rtl $PWD/$dir/gate.v
prep -top $top
memory_map

# The module's own wires are not cut points, so each proof sees the whole cone
# between registers instead of a free value at every named wire.
[match *]
$nomatch

[strategy sat]
use sat
depth 5

# Partitions that hold a memory go to a k-induction proof instead.
[strategy sby]
use sby
depth 5
engine smtbmc yices
CONFIG

cd "$dir"
eqy -f "$id.eqy" > eqy.log 2>&1 || { tail -n 20 eqy.log; echo "prove.sh: $id: not proved"; exit 1; }
echo "prove.sh: $id: proved equivalent"
