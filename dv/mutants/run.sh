#!/usr/bin/env bash
# Runs the mutants of the joined units, each applied to its own copy of the tree
#
# usage: dv/mutants/run.sh TABLE UNIT...
# A mutant is killed when its test fails after the mutated design has passed slang lint. A mutant
# that does not lint, or whose test runs out of wall-clock time, is not killed. MUTANT_JOBS
# mutants run at once.
set -uo pipefail

work=build/mutants
time_limit=${MUTANT_TIME_LIMIT:-1800}
jobs=${MUTANT_JOBS:-1}

# One row: prints "mN unit file:line: verdict"
run_row() {
  local row=$1 unit=$2 test=$3 file=$4 line=$5 old=$6 new=$7 waiver=$8
  local copy="$work/m$row" found status
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -co --exclude-standard | grep -v '^build/' | rsync -a --files-from=- . "$copy"

  # Locate the line by its text, nearest to the recorded line number
  found=$(awk -v want="$old" -v hint="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == want { distance = (FNR > hint) ? FNR - hint : hint - FNR
                   if (best == "" || distance < best) { best = distance; at = FNR } }
    END { if (at) print at }' "$copy/$file")
  if [[ -z "$found" ]]; then
    echo "m$row $unit $file:$line: line gone"
    return
  fi
  NEW="$new" AT="$found" perl -i -pe \
    'if ($. == $ENV{AT}) { my ($indent) = /^(\s*)/; $_ = $indent . $ENV{NEW} . "\n"; }' "$copy/$file"

  if ! make -C "$copy" --no-print-directory lint-slang-full > "$copy/mutant-lint.log" 2>&1; then
    echo "m$row $unit $file:$found: does not build"
    return
  fi

  timeout "$time_limit" make -C "$copy" --no-print-directory "$test" > "$copy/mutant-test.log" 2>&1
  status=$?
  if ((status == 124)); then
    echo "m$row $unit $file:$found: wall-clock time-out, not a kill"
  elif ((status != 0)); then
    echo "m$row $unit $file:$found: killed by $test"
    rm -rf "$copy"
  elif [[ -n "$waiver" ]]; then
    echo "m$row $unit $file:$found: survived, waived: $waiver"
  else
    echo "m$row $unit $file:$found: SURVIVED $test"
  fi
}

if [[ "${1:-}" == --row ]]; then
  shift
  run_row "$@"
  exit 0
fi

table=$1
shift
joined=" $* "
mkdir -p "$work"

# Rows of the joined units, numbered as in the table
awk -F'\t' -v joined="$joined" 'NR > 1 && index(joined, " " $1 " ") {
    printf "%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", NR - 1, $1, $3, $4, $5, $6, $7, $8 }' "$table" \
  > "$work/rows.tsv"

while IFS=$'\t' read -r row unit test file line old new waiver; do
  printf '%s\0' --row "$row" "$unit" "$test" "$file" "$line" "$old" "$new" "${waiver:-}"
done < "$work/rows.tsv" | xargs -0 -n 9 -P "$jobs" "$0" | tee "$work/results.txt"

killed=$(grep -c ': killed by' "$work/results.txt")
survived=$(grep -c ': SURVIVED' "$work/results.txt")
waived=$(grep -c ': survived, waived' "$work/results.txt")
unbuilt=$(grep -c ': does not build' "$work/results.txt")
gone=$(grep -c ': line gone' "$work/results.txt")
timed_out=$(grep -c ': wall-clock time-out' "$work/results.txt")
echo "mutants: $killed killed, $survived survived, $waived waived, $unbuilt unbuilt, $gone gone, $timed_out timed out"
((survived == 0 && timed_out == 0 && waived <= 2 && killed + waived > 0))
