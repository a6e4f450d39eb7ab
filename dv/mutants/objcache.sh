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
# would hit the cache, and the whole copy is compiled at -O0 instead, in about a quarter of
# the time, for its one short test. Otherwise every unchanged file hits the cache with the
# flags of make test.
if [[ ! -f $mode_file ]]; then
  mode=files
  changed=0
  total=0
  for file in *.h *.cpp; do
    size=$(stat -c %s "$file")
    total=$((total + size))
    cmp -s "$file" "$parent/$file" && continue
    case $file in
      *.h) mode=all ;;
      *) changed=$((changed + size)) ;;
    esac
  done
  echo "$mode" > "$mode_file.new" && mv "$mode_file.new" "$mode_file"
  echo "mutant copy compiles in mode $mode ($changed of $total bytes changed)" >&2
fi
mode=$(< "$mode_file")

# CHANGED FILES
# In files mode only the generated files that differ from the parent's are compiled, and
# they are compiled at -O0, as the copy runs one test. They cannot read the precompiled
# header of the -O1 files, so a -O0 one is made for them on first use. The copy builds in
# one job, so no other compile races for it.
source=
for arg in "$@"; do
  [[ $arg == *.cpp ]] && source=$arg
done
if [[ $mode == files ]]; then
  if [[ -z $source || $source == */* || ! -f $source ]] || cmp -s "$source" "$parent/$source"; then
    exec ccache "$@"
  fi
fi

args=()
header=
next_is_header=0
for arg in "$@"; do
  if (( next_is_header )); then
    next_is_header=0
    if [[ $mode == files && $arg == *__pch.h.fast ]]; then
      header=${arg%.fast}
      arg=$header.mutant
    fi
  fi
  [[ $arg == -include ]] && next_is_header=1
  [[ $arg == -O1 ]] && arg=-O0
  args+=("$arg")
done

if [[ -n $header && ! -f $header.mutant.gch ]]; then
  pch_args=()
  skip=0
  for arg in "${args[@]:1}"; do
    if (( skip )); then
      skip=0
      continue
    fi
    case $arg in
      -include | -o) skip=1 ;;
      -c | "$source") ;;
      *) pch_args+=("$arg") ;;
    esac
  done
  "${args[0]}" "${pch_args[@]}" -c -x c++-header "$header" -o "$header.mutant.gch" || exit 1
fi
exec ccache "${args[@]}"
