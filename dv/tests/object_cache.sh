#!/usr/bin/env bash
set -euo pipefail

# Verilator calls this in front of the compiler (OBJCACHE). Only the sources of Verilator's own runtime are cached,
# because they include nothing from the model folder, so the compile command and the source name the object exactly.
cache=${KAL_OBJECT_CACHE:-}
root=$(verilator --getenv VERILATOR_ROOT 2>/dev/null || true)
source="" object="" depend=""
arguments=("$@")
for ((i = 0; i < ${#arguments[@]}; i++)); do
  case "${arguments[i]}" in
    -o) object=${arguments[i + 1]} ;;
    *.cpp) source=${arguments[i]} ;;
  esac
done
if [[ -z "$cache" || -z "$root" || -z "$object" || "$source" != "$root"/include/* ]]; then
  exec "$@"
fi
depend=${object%.o}.d

# KEY
key=$( {
  printf '%s\0' "$@"
  verilator --version
  "$1" --version
  sha256sum "$source"
} | sha256sum | cut -c1-32)
stored=$cache/$key

if [[ -f "$stored.o" && -f "$stored.d" ]]; then
  cp "$stored.o" "$object"
  cp "$stored.d" "$depend"
  exit 0
fi
"$@"

# Keep the object only when its dependencies are all inside the runtime folder.
if [[ -f "$depend" ]] && ! tr ' \\' '\n\n' < "$depend" | grep -v -e '^$' -e ':$' -e "^$root/include/" -q; then
  mkdir -p "$cache"
  temporary=$(mktemp "$cache/.$key.XXXXXX")
  cp "$object" "$temporary.o"
  cp "$depend" "$temporary.d"
  mv "$temporary.d" "$stored.d"
  mv "$temporary.o" "$stored.o"
  rm -f "$temporary"
fi
