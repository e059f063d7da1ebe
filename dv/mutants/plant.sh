#!/usr/bin/env bash
# Applies one planted fault to its own copy of the tree and expects its test to fail with its message
#
# usage: dv/mutants/plant.sh TABLE NAME [MAKE_OPTION...]
set -uo pipefail

table=$1
name=$2
shift 2
IFS=$'\t' read -r _ file old new test message < <(awk -F'\t' -v name="$name" 'NR > 1 && $1 == name' "$table")
if [[ -z "${file:-}" ]]; then
  echo "no planted fault $name in $table"
  exit 1
fi

copy=build/planted/$name
rm -rf "$copy"
mkdir -p "$copy"
git ls-files -co --exclude-standard | grep -v '^build/' | rsync -a --files-from=- . "$copy"

# The old line must be there exactly once
found=$(awk -v want="$old" '{ text = $0; sub(/^[ \t]+/, "", text) } text == want { n++; at = FNR }
  END { if (n == 1) print at }' "$copy/$file")
if [[ -z "$found" ]]; then
  echo "$name: $file does not hold exactly one line: $old"
  exit 1
fi
NEW="$new" AT="$found" perl -i -pe \
  'if ($. == $ENV{AT}) { my ($indent) = /^(\s*)/; $_ = $indent . $ENV{NEW} . "\n"; }' "$copy/$file"
diff "$file" "$copy/$file"

make -C "$copy" --no-print-directory "$@" "$test" > "$copy/planted-test.log" 2>&1
status=$?
if ((status == 0)); then
  echo "$name: $test passed with the planted fault in $file"
  exit 1
fi
if ! grep -rqF --include='*.log' "$message" "$copy/build"; then
  tail -n 20 "$copy/planted-test.log"
  echo "$name: $test failed, but no log holds \"$message\""
  exit 1
fi
echo "$name: $test failed on \"$message\", as planted"
