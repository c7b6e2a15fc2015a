#!/usr/bin/env bash
# usage: draw.sh [--since REV] UNIT COUNT TEST
# Draws COUNT lines of logic from rtl/lub_UNIT*.sv, half of them control logic
# (conditions and assignments of handshake, enable and state signals), and
# appends one mutant a line to mutants.tsv, to be caught by TEST. With --since,
# only lines added or changed since revision REV are drawn.
set -euo pipefail
since=
if [ "${1:-}" = --since ]; then
  since=${2:?usage: draw.sh [--since REV] UNIT COUNT TEST}
  shift 2
fi
unit=$1
count=$2
test=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
shopt -s nullglob globstar
files=()
for file in rtl/lub_"$unit".sv rtl/lub_"$unit"_*.sv; do
  [ -f "$file" ] && files+=("$file")
done
test ${#files[@]} -gt 0 || { echo "no RTL file for unit $unit"; exit 1; }
grep -h -q -P "^[^#]*\bname=\Q$test\E(\s|$)" dv/**/tests.list 2> /dev/null || { echo "no test named $test"; exit 1; }

if [ ! -s "$table" ]; then
  printf '# deliberate test bugs: each row is applied to a copy of the tree, never to rtl/\n' > "$table"
  printf 'id\tfile\tline\told\tnew\ttest\twaiver\n' >> "$table"
fi

# lines added or changed since the revision, as file and line
changed=/dev/null
if [ -n "$since" ]; then
  git rev-parse --verify -q "$since^{commit}" > /dev/null || { echo "no revision $since"; exit 1; }
  changed=$(mktemp)
  trap 'rm -f "$changed"' EXIT
  git diff --no-ext-diff -U0 "$since" -- "${files[@]}" | awk -v OFS='\t' '
    /^\+\+\+ / { file = substr($2, 3) }
    /^@@ / {
      split(substr($3, 2), span, ",")
      count = (2 in span) ? span[2] : 1
      for (i = 0; i < count; i++) print file, span[1] + i
    }' > "$changed"
  test -s "$changed" || { echo "no line of unit $unit changed since $since"; exit 1; }
fi

# candidate lines: file, line, class, text; lines already in the table are left out
candidates=$(awk -F'\t' -v OFS='\t' -v since="$since" '
  FILENAME == ARGV[1] { new[$1, $2] = 1; next }
  FILENAME == ARGV[2] { drawn[$2, $3] = 1; drawn[$2, $4] = 1; next }
  FNR == 1 { skip = 0; macro = 0 }
  {
    text = $0
    sub(/\/\/.*/, "", text)
    gsub(/\t/, " ", text)
    sub(/[ ]+$/, "", text)
    trimmed = text
    sub(/^[ ]+/, "", trimmed)
  }
  text ~ /^[ ]*(property|sequence|function|task)[ ]/ { skip = 1 }
  text ~ /^[ ]*(endproperty|endsequence|endfunction|endtask)/ { skip = 0; next }
  # assertion and cover macros run over several lines until their parentheses close
  macro { depth += gsub(/\(/, "(", text) - gsub(/\)/, ")", text); if (depth <= 0) macro = 0; next }
  trimmed ~ /^`/ { depth = gsub(/\(/, "(", text) - gsub(/\)/, ")", text); if (depth > 0) macro = 1; next }
  skip || trimmed == "" || trimmed ~ /^[.(]/ || (FILENAME, FNR) in drawn || (FILENAME, trimmed) in drawn { next }
  since != "" && !((FILENAME, FNR) in new) { next }
  trimmed ~ /^(logic|wire|reg|bit|int|input|output|inout|parameter|localparam|typedef|import|module|endmodule|genvar|for|assert|assume|cover)[ ;(]/ { next }
  text ~ /rst_n|\$/ || text !~ /(<=|=|if |\? |: )/ { next }
  {
    target = trimmed
    sub(/^assign /, "", target)
    sub(/ *(<=|=).*/, "", target)
    control = trimmed ~ /(^|[ :])if \(/ || target ~ /(^|_)(valid|ready|vld|rdy|en|enable|state|req|ack|gnt|grant|stall|full|empty|push|pop|busy|credit|xoff|pause|flush|drain|start|done|last)(_[qdoi])?(\[.*\])?$/
    print FILENAME, FNR, control ? "control" : "data", text
  }' "$changed" "$table" "${files[@]}")

# each line gets the first fault of the fixed list that fits it, counted from line mod list size
mutate() {
  awk -F'\t' -v OFS='\t' '
    function try(pattern, replacement,    copy) {
      copy = text
      if (sub(pattern, replacement, copy) && copy != text) { found[++n] = copy }
    }
    {
      text = $4
      sub(/^[ ]+/, "", text)
      n = 0
      delete found
      try(" == ", " != ")
      try(" != ", " == ")
      try("&&", "||")
      try("\\|\\|", "\\&\\&")
      try(" & ", " | ")
      try(" \\| ", " \\& ")
      try(" \\+ ", " - ")
      try(" - ", " + ")
      try(" < ", " <= ")
      try(" > ", " >= ")
      try("1'\''b1", "1'\''b0")
      try("1'\''b0", "1'\''b1")
      if (match(text, /[~!][A-Za-z_(]/)) { found[++n] = substr(text, 1, RSTART - 1) substr(text, RSTART + 1) }
      if (gsub(/\?/, "?", text) == 1 && gsub(/:/, ":", text) == 1 && match(text, /\? .* : [^;]*/)) {
        split(substr(text, RSTART + 2, RLENGTH - 2), arms, " : ")
        found[++n] = substr(text, 1, RSTART - 1) "? " arms[2] " : " arms[1] substr(text, RSTART + RLENGTH)
      }
      if (match(text, /\[[A-Za-z_][A-Za-z0-9_.]*\]/)) {
        found[++n] = substr(text, 1, RSTART + RLENGTH - 2) " + 1" substr(text, RSTART + RLENGTH - 1)
      }
      if (n > 0) print $1, $2, text, found[$2 % n + 1]
    }'
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"lub-mutants-$unit" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

control=$(((count + 1) / 2))
drawn=$( {
  grep -P '\tcontrol\t' <<< "$candidates" | mutate | shuf -n "$control" --random-source=<(random_source)
  grep -P '\tdata\t' <<< "$candidates" | mutate | shuf -n $((count - control)) --random-source=<(random_source)
} || true)
test -n "$drawn" || { echo "no line left to draw in unit $unit"; exit 1; }

last=$(grep -o -P '^m\K[0-9]+' "$table" | sort -n | tail -1 || true)
number=$((10#${last:-0}))
while IFS=$'\t' read -r file line old new; do
  number=$((number + 1))
  printf 'm%03d\t%s\t%s\t%s\t%s\t%s\n' "$number" "$file" "$line" "$old" "$new" "$test" | tee -a "$table"
done <<< "$drawn"
