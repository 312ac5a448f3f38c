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
# A row of dv/mutants/proof_tops.tsv proves its fault in the module that reads the mutated
# module's outputs, for a fault that only that reader's use of the outputs hides.
parent=$(grep -v '^#' dv/mutants/proof_tops.tsv | awk -F'\t' -v id="$id" '$1 == id { print $2 }')
instance=$(grep -v '^#' dv/mutants/proof_tops.tsv | awk -F'\t' -v id="$id" '$1 == id { print $3 }')
# Modules shared by several units sit below every unit's own files.
others=$(cat "$list" rtl/units/shared.f | sort -u | { grep -v -x -F "$file" || true; } |
  { grep -v -x -F "rtl/units/$parent.v" || true; } | sed "s|^|$PWD/|" | tr '\n' ' ')
lib="$PWD/rtl/lib/rrm_fifo.v $PWD/rtl/lib/rrm_rr_arb.v $PWD/rtl/lib/rrm_skid.v"
gold_files="$PWD/$file"
gate_files="$PWD/$dir/gate.v"
if [ -n "$parent" ]; then
  # A black box of a parameterized library module loses its port widths when flattened, so
  # the library is read in full for the reading module.
  gold_files="$gold_files $PWD/rtl/units/$parent.v $lib"
  gate_files="$gate_files $PWD/rtl/units/$parent.v $lib"
  lib=""
  top=$parent
fi
# The RAM wrapper is a black box on both sides, because only its ports can differ.
read_ram="read_verilog -sv -lib $PWD/rtl/lib/rrm_ram_1r1w.v"
# The unit's other modules and the library sit below the mutated module and are the same on
# both sides, so they are black boxes too. This keeps each proof to the mutated module's own logic.
read_sub="read_verilog -sv -lib -I$PWD/rtl/include $lib $others"
read_rtl="read_verilog -sv -I$PWD/rtl/include"

# A proof in the reading module matches nothing inside the mutated instance, so its
# registers fall into the partitions of the reader's own logic.
whole=""
[ -z "$parent" ] || whole=$(printf 'gold-nomatch %s.*\ngate-nomatch %s.*' "$instance" "$instance")
flatten=""
[ -z "$parent" ] || flatten=flatten
nomatch=$(grep -ohP '^\s*wire\b.*?\K[A-Za-z_][A-Za-z0-9_]*(?=\s*(\[[^]]*\])?\s*[;=])' "$file" ${parent:+rtl/units/$parent.v} | sort -u |
  while read -r name; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$name" "$name"; done)

cat > "$dir/$id.eqy" <<CONFIG
[gold]
$read_ram
$read_sub
$read_rtl $gold_files
prep -top $top
$flatten
memory_map

[gate]
$read_ram
$read_sub
$read_rtl $gate_files
prep -top $top
$flatten
memory_map

# The module's own wires are not cut points, so each proof sees the whole cone
# between registers instead of a free value at every named wire.
[match *]
$nomatch
$whole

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
