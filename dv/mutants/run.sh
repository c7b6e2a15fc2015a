#!/usr/bin/env bash
# Applies each row of mutants.tsv to its own copy of the tree under build/mutants/
# and runs the row's test there. Only a failing test kills a mutant. The old text
# of a row is matched with runs of blanks taken as one. Row ids given as arguments
# limit the run to those rows.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
jobs=${MUTANT_JOBS:-$(nproc)}
rows=$(grep -v -P '^(#|id\t|\s*$)' "$table" 2> /dev/null)
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' 'BEGIN { for (i = 1; i < ARGC; i++) wanted[ARGV[i]] = 1; ARGC = 1 } $1 in wanted' "$@" <<< "$rows")
  test "$(wc -l <<< "$rows")" -eq $# || { echo "mutants: not every row given is in the table"; exit 1; }
fi
if [ -z "$rows" ]; then
  echo "mutants: no mutant is drawn yet"
  exit 0
fi

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # the row's line, or the one line that still holds its text
  local target
  target=$(OLD="$old" awk -v at="$line" '
    BEGIN { want = ENVIRON["OLD"]; gsub(/[ \t]+/, " ", want) }
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]*(\/\/.*)?$/, "", text); gsub(/[ \t]+/, " ", text) }
    text == want { hits[++n] = FNR }
    END { for (i = 1; i <= n; i++) if (hits[i] == at) { print at; exit } print n == 1 ? hits[1] : n ? "several" : "gone" }
  ' "$copy/$file" 2> /dev/null)
  case "$target" in
    gone | "") echo "mutant $id: line gone, remove this row ($file:$line)"; return ;;
    several) echo "mutant $id: error: its text stands on several lines, set the line ($file:$line)"; return ;;
  esac
  OLD="$old" NEW="$new" awk -v at="$target" 'FNR == at { indent = $0; sub(/[^ ].*/, "", indent); $0 = indent ENVIRON["NEW"] } { print }' \
    "$root/$file" > "$copy/$file"

  local result status
  python3 "$copy/dv/run_tests.py" -j 1 --filter "^$test\$" > "$copy/runner.log" 2>&1
  result=$(grep -P "^\w+ +\Q$test\E " "$copy/runner.log")
  case "$result" in
    PASS*) status="survived" ;;
    FAIL*"build error"*) status="build error, remove this row" ;;
    FAIL*timeout*) status="timed out, not a kill" ;;
    FAIL*"exit "* | FAIL*"no pass line"*) status="killed" ;;
    *) status="error: ${result:-test $test did not run}" ;;
  esac
  if [ "$status" = survived ] && [[ "$waiver" == equivalent,* ]]; then
    if python3 dv/mutants/equiv.py "$id" > "$copy/equiv.log" 2>&1; then
      status="$waiver"
    else
      status="survived, not proved equivalent: $(tail -n 1 "$copy/equiv.log")"
    fi
  elif [ "$status" = survived ] && [ -n "$waiver" ]; then
    status="waived, $waiver"
  fi
  echo "mutant $id: $status ($file:$target, $test)"
}

# at most two survivors may be waived, each with its reason in the last column
waivers=$(grep -v -P '^(#|id\t|\s*$)' "$table" | awk -F'\t' '$7 != "" && $7 !~ /^equivalent, /' | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers waivers, at most 2 are allowed"
  exit 1
fi

run_row() {
  local id file line old new test waiver
  IFS=$'\t' read -r id file line old new test waiver <<< "$1"
  run_one "$id" "$file" "$line" "$old" "$new" "$test" "$waiver" > "build/mutants/$id.result"
}
export root
export -f run_one run_row

mkdir -p build/mutants
python3 dv/jobs.py -j "$jobs" bash -c 'run_row "$1"' _ {} <<< "$rows"

killed=0
proved=0
waived=0
other=0
while IFS=$'\t' read -r id _; do
  cat "build/mutants/$id.result"
  if grep -q -E ": killed \(" "build/mutants/$id.result"; then
    killed=$((killed + 1))
  elif grep -q -E ": equivalent, .* \(" "build/mutants/$id.result"; then
    proved=$((proved + 1))
  elif grep -q -E ": waived, .* \(" "build/mutants/$id.result"; then
    waived=$((waived + 1))
  else
    other=$((other + 1))
  fi
done <<< "$rows"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $other not killed"
test "$other" -eq 0
