#!/usr/bin/env bash
# Compiler wrapper that shares Verilator's runtime objects between builds
#
# Verilator's makefile compiles its runtime library (verilated.cpp and the
# like) into every build folder, which costs about 25 CPU seconds a build.
# The makefile calls the compiler through OBJCACHE, so this script takes that
# place: a source from Verilator's include folder is compiled once per set of
# flags into RUNTIME_CACHE and copied from there; anything else is compiled as
# usual.
set -u

cache=${RUNTIME_CACHE:-}
source=${!#}
output=""
previous=""
for arg in "$@"; do
  [ "$previous" = -o ] && output=$arg
  previous=$arg
done

case $source in
  */verilator/include/*.cpp) ;;
  *) exec "$@" ;;
esac
[ -n "$cache" ] && [ -n "$output" ] && [ -f "$source" ] || exec "$@"

# Every flag, the compiler and the source's text go into the key. The output
# name is left out, because it names the same object in every build folder.
key=$(
  {
    for arg in "$@"; do
      [ "$arg" = "$output" ] || printf '%s\n' "$arg"
    done
    command -v "$1"
    "$1" --version 2>&1 | head -n 1
    cat "$source"
  } | sha256sum | cut -c1-32
)
mkdir -p "$cache"
object=$cache/$key.o

# The first build to need an object compiles it, and the others wait for it.
exec 9>"$object.lock"
flock 9
if [ ! -s "$object" ]; then
  "$@" || exit
  cp "$output" "$object.tmp" && mv "$object.tmp" "$object"
else
  cp "$object" "$output"
fi
