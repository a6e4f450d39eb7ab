#!/usr/bin/env bash
# Compiler prefix for the testbench build of a mutant copy, run in the copy's sim folder.
set -u
shopt -s nullglob
parent=$MUTANT_PARENT_SIM/$(basename "$PWD")
mode_file=.mutant_compile_mode
[[ -d $parent ]] || exec ccache "$@"

# MODE
# The generated files are compared with those of the parent build once, before the first
# compile. A changed header reaches every file through the precompiled header, so nothing
# would hit the cache, and the copy is compiled at -O0 instead, in about a quarter of the
# time, for its one short test. The same holds when the changed files hold more than a
# quarter of the code.
if [[ ! -f $mode_file ]]; then
  mode=cached
  changed=0
  total=0
  for file in *.h *.cpp; do
    size=$(stat -c %s "$file")
    total=$((total + size))
    cmp -s "$file" "$parent/$file" && continue
    case $file in
      *.h) mode=O0 ;;
      *) changed=$((changed + size)) ;;
    esac
  done
  (( changed * 4 > total )) && mode=O0
  echo "$mode" > "$mode_file.new" && mv "$mode_file.new" "$mode_file"
  echo "mutant copy compiles in mode $mode ($changed of $total bytes changed)" >&2
fi

# COMPILE
if [[ $(< "$mode_file") == cached ]]; then
  exec ccache "$@"
fi
args=()
for arg in "$@"; do
  [[ $arg == -O1 ]] && arg=-O0
  args+=("$arg")
done
exec ccache "${args[@]}"
