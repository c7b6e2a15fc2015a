#!/usr/bin/env bash
# Runs every proof under dv/formal from the repository root, JOBS at a time,
# within the job slots of dv/jobs.py, which SymbiYosys shares.
# usage: dv/formal/run.sh OUT_DIR JOBS [PROOF.sby ..]
# A proof passes only when SymbiYosys reports PASS; a failed, undecided,
# timed-out or broken proof fails the run.
set -uo pipefail
cd "$(dirname "$0")/../.."

out=${1:-build/formal}
jobs=${2:-2}
shift 2 2> /dev/null
proofs=("$@")
if [ ${#proofs[@]} -eq 0 ]; then
  mapfile -t proofs < <(ls dv/formal/*/*.sby 2> /dev/null | sort)
fi
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proof found"
  exit 1
fi
command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }
mkdir -p "$out"

one() {
  local sby=$1 out=$2 name start status rc
  name=$(basename "$sby" .sby)
  start=$(date +%s)
  sby -f -d "$out/$name" "$sby" > "$out/$name.log" 2>&1
  rc=$?
  case $rc in
    0) status=passed ;;
    2) status="failed (counterexample in $out/$name)" ;;
    4) status="failed (undecided)" ;;
    8) status="failed (timeout)" ;;
    *) status="failed (error $rc, see $out/$name.log)" ;;
  esac
  echo "formal $name: $status $(($(date +%s) - start)) s"
}
export -f one

start=$(date +%s)
printf '%s\n' "${proofs[@]}" | python3 dv/jobs.py -j "$jobs" bash -c 'one "$1" "$2"' _ {} "$out" \
  | tee "$out/summary.txt"
passed=$(grep -c ': passed ' "$out/summary.txt")
failed=$(grep -c ': failed ' "$out/summary.txt")
echo "formal: $passed passed, $failed failed in $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ] && [ "$passed" -eq ${#proofs[@]} ]
