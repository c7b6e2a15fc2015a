#!/usr/bin/env bash
# usage: equiv.sh FILE LINE OLD NEW DEPTH
# Bounded equivalence of the module in FILE against its mutant, from a reset
# in the first cycle for DEPTH cycles, on every output of that module.
set -euo pipefail
file=$1
line=$2
old=$3
new=$4
depth=$5
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mktemp -d "$root/build/equiv.XXXXXX")
trap 'rm -rf "$work"' EXIT
module=$(basename "$file" .sv)

mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl/." "$work/gold/"
cp -r "$root/rtl/." "$work/gate/"
OLD="$old" NEW="$new" awk -v at="$line" '
  FNR == at {
    text = $0; sub(/^[ \t]+/, "", text); gsub(/[ \t]+/, " ", text)
    want = ENVIRON["OLD"]; gsub(/[ \t]+/, " ", want)
    if (text != want) { exit 3 }
    indent = $0; sub(/[^ ].*/, "", indent); $0 = indent ENVIRON["NEW"]
  }
  { print }' "$root/$file" > "$work/gate/${file#rtl/}"

read_design() {
  echo "read_slang -F $work/$1/lub.f --top $module"
  echo "hierarchy -top $module"
  echo "flatten"
  echo "rename $module $1"
  echo "design -stash $1_design"
}

{
  read_design gold
  read_design gate
  echo "design -copy-from gold_design -as gold gold"
  echo "design -copy-from gate_design -as gate gate"
  echo "proc"
  echo "opt_clean"
  echo "async2sync"
  echo "miter -equiv -flatten -make_outputs gold gate miter"
  echo "hierarchy -top miter"
  echo "sat -verify -seq $depth -set-at 1 in_rst_ni 0 -prove trigger 0 -set-init-zero -timeout 600 miter"
} > "$work/miter.ys"
yosys -q "$work/miter.ys" > "$work/miter.log" 2>&1 || { tail -n 5 "$work/miter.log"; exit 1; }
