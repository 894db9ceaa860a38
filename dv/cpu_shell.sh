#!/usr/bin/env bash
# Recipe shell of the Makefile: runs one recipe line and logs its CPU seconds.
# Usage: cpu_shell.sh LOG TARGET -c COMMAND
# $(shell ...) calls come without a target and run untimed.
if [ "$2" = -c ]; then
  exec /bin/sh "${@:2}"
fi
log=$1
target=$2
shift 2
mkdir -p "$(dirname "$log")"

# Bash's time keyword counts every child the line waited for. The command keeps
# its own stderr on descriptor 3, so only the time line reaches the log.
TIMEFORMAT="cpu	$target	%3R	%3U	%3S"
{ time /bin/sh "$@" 2>&3; } 3>&2 2>>"$log"
