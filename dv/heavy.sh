#!/usr/bin/env bash
# Runs a command once one of HEAVY_SLOTS memory slots is free
set -u
slots=${HEAVY_SLOTS:-2}
locks=${HEAVY_LOCKS:-build/heavy}
mkdir -p "$locks"
while true; do
  for ((slot = 1; slot <= slots; slot++)); do
    flock -n -E 199 "$locks/$slot.lock" "$@"
    status=$?
    ((status != 199)) && exit $status
  done
  sleep 2
done
