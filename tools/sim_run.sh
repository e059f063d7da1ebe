#!/usr/bin/env bash
# Runs one simulation and passes on its output and exit status. Under heavy load Poppy can report
# an internal fault and start the run anew at level 5, which runs several times slower and then
# outlasts the test's time limit, so the first such run is stopped and started once more.
set -u

output=$(mktemp)
pid=
trap 'rm -f "$output"' EXIT
trap '[[ -n $pid ]] && kill -- -"$pid" 2> /dev/null; exit 143' TERM INT

for attempt in 1 2; do
  : > "$output"
  setsid "$@" > "$output" 2>&1 &
  pid=$!
  restarted=0
  while kill -0 "$pid" 2> /dev/null; do
    if ((attempt == 1)) && grep -q 'starting anew (at level' "$output"; then
      kill -- -"$pid" 2> /dev/null
      restarted=1
      break
    fi
    sleep 1
  done
  wait "$pid"
  status=$?
  if ((restarted)); then
    echo "sim_run.sh: the simulator started the run anew at level 5, so it was stopped and started again"
    continue
  fi
  cat "$output"
  exit "$status"
done
