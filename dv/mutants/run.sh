#!/usr/bin/env bash
# Runs the mutants of the joined units, each applied to its own copy of the tree
#
# usage: dv/mutants/run.sh TABLE UNIT...
# A mutant is killed when its test fails after the mutated design has passed slang lint. A mutant
# that does not lint, or whose test runs out of wall-clock time, is not killed.
set -uo pipefail

table=$1
shift
joined=" $* "
root=$(pwd)
work=build/mutants
time_limit=${MUTANT_TIME_LIMIT:-1200}
mkdir -p "$work"

killed=0
survived=0
waived=0
unbuilt=0
gone=0
timed_out=0
row=0

while IFS=$'\t' read -r unit kind test file line old new waiver; do
  [[ "$unit" == unit ]] && continue
  row=$((row + 1))
  [[ "$joined" == *" $unit "* ]] || continue
  copy="$work/m$row"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -co --exclude-standard | grep -v '^build/' | rsync -a --files-from=- . "$copy"

  # Locate the line by its text, starting at the recorded line number
  found=$(awk -v want="$old" -v hint="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == want { distance = (FNR > hint) ? FNR - hint : hint - FNR
                   if (best == "" || distance < best) { best = distance; at = FNR } }
    END { if (at) print at }' "$copy/$file")
  if [[ -z "$found" ]]; then
    echo "m$row $unit $file:$line: line gone"
    gone=$((gone + 1))
    continue
  fi
  OLD="$old" NEW="$new" AT="$found" perl -i -pe \
    'if ($. == $ENV{AT}) { my ($indent) = /^(\s*)/; $_ = $indent . $ENV{NEW} . "\n"; }' "$copy/$file"

  if ! make -C "$copy" --no-print-directory lint-slang-full > "$copy/mutant-lint.log" 2>&1; then
    echo "m$row $unit $file:$found: does not build"
    unbuilt=$((unbuilt + 1))
    continue
  fi

  timeout "$time_limit" make -C "$copy" --no-print-directory "$test" > "$copy/mutant-test.log" 2>&1
  status=$?
  if ((status == 124)); then
    echo "m$row $unit $file:$found: wall-clock time-out, not a kill"
    timed_out=$((timed_out + 1))
  elif ((status != 0)); then
    echo "m$row $unit $file:$found: killed by $test"
    killed=$((killed + 1))
    rm -rf "$copy"
  elif [[ -n "${waiver:-}" ]]; then
    echo "m$row $unit $file:$found: survived, waived: $waiver"
    waived=$((waived + 1))
  else
    echo "m$row $unit $file:$found: SURVIVED $test"
    survived=$((survived + 1))
  fi
done < "$root/$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $unbuilt unbuilt, $gone gone, $timed_out timed out"
((survived == 0 && timed_out == 0 && waived <= 2 && killed + survived + waived > 0))
