#!/usr/bin/env bash
# Runs a simulator command and keeps its wall, user and system seconds in FILE.time beside the
# FILE.log that its output goes to. Output that goes elsewhere is not timed.
log=$(readlink -f /proc/$$/fd/1 2>/dev/null || true)
if [[ $log == *.log && -f $log ]]; then
  exec /usr/bin/time -f '%e %U %S' -o "${log%.log}.time" "$@"
fi
exec "$@"
