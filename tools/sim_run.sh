#!/usr/bin/env bash
# Runs one simulation, pinned to a processor of its own while one is free, and keeps its wall,
# user and system seconds in FILE.time beside the FILE.log that its output goes to.
#
# Poppy starts a second thread that spins while the first simulates. On a processor of its own
# the spinner yields to its simulation, but where the run may move between processors it takes
# a fifth to a half of the run's processor time from other jobs, so each run holds a lock on one
# of the processors that it may use. When every processor is held, the run is not pinned.
set -u

# PROCESSOR
processors=()
for range in $(taskset -pc $$ | sed 's/.*: //' | tr , ' '); do
  if [[ $range == *-* ]]; then
    processors+=($(seq "${range%-*}" "${range#*-}"))
  else
    processors+=("$range")
  fi
done
locks=${SIM_PROCESSOR_LOCKS:-${TMPDIR:-/tmp}/sim-processors-$(id -u)}
mkdir -p "$locks"
pin=()
for processor in "${processors[@]}"; do
  exec {lock}> "$locks/$processor"
  if flock -n "$lock"; then
    pin=(taskset -c "$processor")
    break
  fi
  exec {lock}>&-
done

# RUN
log=$(readlink -f /proc/$$/fd/1 2>/dev/null || true)
if [[ $log == *.log && -f $log ]]; then
  exec /usr/bin/time -f '%e %U %S' -o "${log%.log}.time" "${pin[@]}" "$@"
fi
exec "${pin[@]}" "$@"
