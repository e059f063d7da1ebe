#!/usr/bin/env bash
# Runs the mutants of the joined units, each applied to its own copy of the tree
#
# usage: dv/mutants/run.sh --rows TABLE UNIT... | --row TABLE NUMBER | --summary RESULT...
# A mutant is killed when its test fails after the mutated design has passed slang lint. A mutant
# that does not lint or whose line is gone is not killed, and neither is one whose test runs out of
# wall-clock time, is ended by a signal or lacks its make target or a command. The summary fails on
# all of these. Each row is a make target of its own (mutants.mk), so make decides how many run at
# once.
set -uo pipefail

work=build/mutants
time_limit=${MUTANT_TIME_LIMIT:-1800}
signalled='^bash: line [0-9]+: +[0-9]+ Killed|\] (Killed|Error 137)$'
not_found=': command not found$|\] Error 127$'

# One row: prints "mN unit file:line: verdict"
run_row() {
  local row=$1 unit=$2 test=$3 file=$4 line=$5 old=$6 new=$7 waiver=$8
  local copy="$work/m$row" found status lint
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

  # A file that only the bonded block or only the BCH codec holds is linted in that build
  lint=lint-slang-full
  if ! grep -qx "$file" rtl/hv_fec.f && grep -qx "$file" rtl/hv_fec_bond.f; then
    lint=lint-slang-bond
  elif ! grep -qx "$file" rtl/hv_fec.f && grep -qx "$file" rtl/hv_bch.f; then
    lint=lint-slang-bch
  fi
  if ! make -C "$copy" --no-print-directory "$lint" > "$copy/mutant-lint.log" 2>&1; then
    echo "m$row $unit $file:$found: does not build"
    return
  fi

  timeout "$time_limit" make -C "$copy" --no-print-directory "$test" > "$copy/mutant-test.log" 2>&1
  status=$?
  # A test stopped by the memory limit, or one whose target or tool is missing, has checked nothing
  if ((status == 124)); then
    echo "m$row $unit $file:$found: wall-clock time-out, not a kill"
  elif ((status != 0)) && grep -qE "$signalled" "$copy/mutant-test.log"; then
    echo "m$row $unit $file:$found: test ended by a signal, not a kill"
  elif ((status != 0)) && grep -q 'No rule to make target' "$copy/mutant-test.log"; then
    echo "m$row $unit $file:$found: no make target $test, not a kill"
  elif ((status != 0)) && grep -qE "$not_found" "$copy/mutant-test.log"; then
    echo "m$row $unit $file:$found: a command of $test not found, not a kill"
  elif ((status != 0)); then
    echo "m$row $unit $file:$found: killed by $test"
    rm -rf "$copy"
  elif [[ -n "$waiver" ]]; then
    echo "m$row $unit $file:$found: survived, waived: $waiver"
  else
    echo "m$row $unit $file:$found: SURVIVED $test"
  fi
}

# One row by its number in the table: --row TABLE NUMBER
if [[ "${1:-}" == --row ]]; then
  IFS=$'\t' read -r unit _ test file line old new waiver < <(awk -v row="$3" 'NR == row + 1' "$2")
  run_row "$3" "$unit" "$test" "$file" "$line" "$old" "$new" "${waiver:-}"
  exit 0
fi

# The summary of the rows' results: --summary RESULT...
# It passes only when every row given was killed or survived with a waiver, and at most two were
# waived. A missing or empty result, or a line without a known verdict, fails it.
if [[ "${1:-}" == --summary ]]; then
  shift
  rows=$#
  mkdir -p "$work"
  for result in "$@"; do
    if [[ -s "$result" ]]; then
      cat "$result"
    else
      echo "$(basename "$result" .result): no result"
    fi
  done > "$work/results.txt"
  killed=$(grep -c ': killed by' "$work/results.txt")
  survived=$(grep -c ': SURVIVED' "$work/results.txt")
  waived=$(grep -c ': survived, waived' "$work/results.txt")
  unbuilt=$(grep -c ': does not build' "$work/results.txt")
  gone=$(grep -c ': line gone' "$work/results.txt")
  timed_out=$(grep -c ': wall-clock time-out' "$work/results.txt")
  not_run=$(grep -cE ': (test ended by a signal|no make target|a command of .*not found)' \
    "$work/results.txt")
  lines=$(wc -l < "$work/results.txt")
  unread=$((lines - killed - survived - waived - unbuilt - gone - timed_out - not_run))
  cat "$work/results.txt"
  echo "mutants: $rows rows, $killed killed, $survived survived, $waived waived," \
    "$unbuilt unbuilt, $gone gone, $timed_out timed out, $not_run not run," \
    "$unread without a verdict"
  ((rows > 0 && lines == rows && killed + waived == rows && waived <= 2))
  exit
fi

# Row numbers of the joined units, unit by unit: --rows TABLE UNIT...
if [[ "${1:-}" == --rows ]]; then
  table=$2
  shift 2
  for unit in "$@"; do
    awk -F'\t' -v unit="$unit" 'NR > 1 && $1 == unit { print NR - 1 }' "$table"
  done
  exit 0
fi

echo "usage: $0 --rows TABLE UNIT... | --row TABLE NUMBER | --summary RESULT..."
exit 1
