#!/usr/bin/env bash
# Compiler wrapper for the OBJCACHE hook of verilated.mk, which compiles the Verilator
# runtime once per set of flags and copies it into every later simulator build.
# Usage: vl_runtime_cache.sh COMPILER ARGS...
set -eu

# Only the runtime files of the Verilator include folder are kept
source=${!#}
case $source in
  */include/verilated*.cpp) ;;
  *) exec "$@" ;;
esac
cache=${VL_RUNTIME_CACHE:-}
[ -n "$cache" ] || exec "$@"

# The object is named by the compiler, every flag but the output name, the source text and
# the Verilator version, because the runtime headers change with it
output=
key_args=()
previous=
for arg in "$@"; do
  if [ "$previous" = -o ]; then
    output=$arg
  else
    key_args+=("$arg")
  fi
  previous=$arg
done
[ -n "$output" ] || exec "$@"
key=$( { "$1" --version; printf '%s\n' "${key_args[@]}"; cat "$source" \
  "$(dirname "$source")/verilated_config.h"; } | sha1sum | cut -c1-16)
cached=$cache/$(basename "$output" .o)-$key
depend=${output%.o}.d

# Builds that start together wait on a lock for the first one to compile the file, which
# costs them no CPU time
mkdir -p "$cache"
exec 9> "$cached.lock"
flock 9
if [ -f "$cached.o" ] && [ -f "$cached.d" ]; then
  cp "$cached.o" "$output"
  cp "$cached.d" "$depend"
  exit 0
fi

"$@"
cp "$output" "$cached.o.$$"
mv "$cached.o.$$" "$cached.o"
if [ -f "$depend" ]; then
  cp "$depend" "$cached.d.$$"
  mv "$cached.d.$$" "$cached.d"
fi
