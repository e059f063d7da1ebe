#!/usr/bin/env bash
# Draws one-line RTL faults and appends them to the mutant table
#
# usage: dv/mutants/draw.sh COUNT SEED UNIT:TEST:FILE[:RANGES]... >> dv/mutants/mutants.tsv
# Half of the lines are drawn from control logic and half from the datapath, in turn across
# the units. Each line gets the first operator of the fixed list below that it contains.
# RANGES (FIRST-LAST,FIRST-LAST...) limits a file's lines, for a draw over changed lines only.
set -euo pipefail

count=$1
seed=$2
shift 2

# Fixed operator list: old text, new text
operators=(
  ' == '    ' != '
  ' != '    ' == '
  ' && '    ' || '
  ' || '    ' && '
  ' + '     ' - '
  ' - '     ' + '
  ' >= '    ' > '
  ' > '     ' >= '
  ' < '     ' <= '
  "1'b1"    "1'b0"
  "1'b0"    "1'b1"
  ' & '     ' | '
  ' | '     ' & '
  ' ^ '     ' & '
  '!'       ''
  '~'       ''
)

control='valid|ready|state|count|advance|first|last|pending|full|empty|credit|enable|error|lock|push|pop|start|done|busy|discard|pad|phase|bank|commit|tlast|index|address|pointer|stamp|select|request|response'

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null
}

# Statement lines that hold an operator, outside comments, declarations and assertions. A
# parameter declaration is skipped to its end, because a fault in a constant cannot be told apart
# from another constant that gives the same value.
candidates() {
  local file=$1
  awk '
    declaration { if ($0 ~ /[;,][[:space:]]*(\/\/.*)?$/) declaration = 0; next }
    /^[[:space:]]*(localparam|parameter)/ && $0 !~ /[;,][[:space:]]*(\/\/.*)?$/ { declaration = 1; next }
    /^[[:space:]]*\/\// { next }
    /assert|assume|cover|\$error|\$fatal|\$display/ { next }
    /for \(|rst_n|unused|genvar|^[[:space:]]*\./ { next }
    /^[[:space:]]*(localparam|parameter|typedef|import|input|output|module|function|endfunction)/ { next }
    /(==|!=|&&|\|\||[^<]<[^<=]|>=|[^-]>[^>]| \+ | - |1.b[01]| & | \| | \^ |!|~)/ { print FNR }
  ' "$file"
}

# A cast width such as (WIDTH + 1)'(x) only sizes a value, so operators inside one are left alone
without_casts() {
  perl -pe "s/\([^()]*\)'//g" <<< "$1"
}

operator_for() {
  local text index
  text=$(without_casts "$1")
  for ((index = 0; index < ${#operators[@]}; index += 2)); do
    if [[ "$text" == *"${operators[index]}"* ]]; then
      printf '%s\t%s\n' "${operators[index]}" "${operators[index + 1]}"
      return 0
    fi
  done
  return 1
}

# The line with its first use of an operator outside cast widths replaced
mutate() {
  OLD=$2 NEW=$3 perl -pe "s/\Q\$ENV{OLD}\E(?![^()]*\)')/\$ENV{NEW}/" <<< "$1"
}

declare -a pool_control pool_data
# Whether a line lies in a list of ranges, or the list is empty
in_ranges() {
  local line=$1 ranges=$2 range
  [[ -z "$ranges" ]] && return 0
  for range in ${ranges//,/ }; do
    ((line >= ${range%-*} && line <= ${range#*-})) && return 0
  done
  return 1
}

for spec in "$@"; do
  IFS=: read -r unit test file ranges <<< "$spec"
  while read -r line; do
    in_ranges "$line" "$ranges" || continue
    text=$(sed -n "${line}p" "$file")
    operator_for "$text" > /dev/null || continue
    if grep -Eq "$control" <<< "$text"; then
      pool_control+=("$unit:$test:$file:$line")
    else
      pool_data+=("$unit:$test:$file:$line")
    fi
  done < <(candidates "$file")
done

# Draw in turn across the units, half control and half data
draw() {
  local wanted=$1
  shift
  local -A taken_by_unit=()
  local picked=0 round=0 entry unit
  mapfile -t shuffled < <(printf '%s\n' "$@" | shuf --random-source=<(random_source))
  while ((picked < wanted && round < 100)); do
    for entry in "${shuffled[@]}"; do
      ((picked < wanted)) || break
      unit=${entry%%:*}
      [[ -n "${taken_by_unit[$unit]:-}" && ${taken_by_unit[$unit]} -gt $round ]] && continue
      [[ -n "${used[$entry]:-}" ]] && continue
      used[$entry]=1
      taken_by_unit[$unit]=$((round + 1))
      echo "$entry"
      picked=$((picked + 1))
    done
    round=$((round + 1))
  done
}

declare -A used=()
{
  draw $((count / 2)) "${pool_control[@]}" | sed 's/$/:control/'
  draw $((count - count / 2)) "${pool_data[@]}" | sed 's/$/:data/'
} | while IFS=: read -r unit test file line kind; do
  text=$(sed -n "${line}p" "$file")
  IFS=$'\t' read -r old new < <(operator_for "$text")
  old_line=$(sed 's/^[[:space:]]*//' <<< "$text")
  new_line=$(sed 's/^[[:space:]]*//' <<< "$(mutate "$text" "$old" "$new")")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$kind" "$test" "$file" "$line" "$old_line" "$new_line"
done
