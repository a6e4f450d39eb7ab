#!/usr/bin/env bash
# Deliberate test bugs: each row of planted_bugs.tsv is applied with sed to its own copy of the
# design taken by git archive, never to the checkout, and the one test named in the row is run.
# Usage: run_planted.sh [id ...], from anywhere in the repository.
set -u
root=$(git rev-parse --show-toplevel)
out=$root/build/planted
commit=$(git -C "$root" rev-parse HEAD)
mkdir -p "$out"

# sed pattern and replacement with every special character escaped
pattern() { printf '%s' "$1" | sed -e 's/[]\/$*.^[]/\\&/g'; }
replacement() { printf '%s' "$1" | sed -e 's/[\/&]/\\&/g'; }

while IFS=$'\t' read -r id file old new _ test _; do
  [[ $id == \#* || $id == id ]] && continue
  [[ $# -gt 0 && " $* " != *" $id "* ]] && continue
  copy=$out/$id
  rm -rf "$copy" && mkdir -p "$copy"
  git -C "$root" archive "$commit" Makefile rtl dv syn include | tar -x -C "$copy"
  if [[ $(grep -cF -- "$old" "$copy/$file") != 1 ]]; then
    echo "$id: NOT APPLIED, old text not on exactly one line of $file"
    continue
  fi
  sed -i "s/$(pattern "$old")/$(replacement "$new")/" "$copy/$file"
  if ! grep -qF -- "$new" "$copy/$file"; then
    echo "$id: NOT APPLIED, new text not found after sed"
    continue
  fi
  make -C "$copy" BUILD_DIR=build JOBS=2 "test-$test" < /dev/null > "$out/$id.log" 2>&1
  log=$copy/build/results/$test.log
  if grep -q 'missing prerequisite' "$log"; then
    echo "$id: NO KILL, build failed"
  elif grep -q 'timed out after' "$log"; then
    echo "$id: NO KILL, wall-clock time-out"
  elif [[ $(cat "$copy/build/results/$test.status") == *PASS ]]; then
    echo "$id: NOT CAUGHT at $commit, $test passed"
  else
    echo "$id: CAUGHT at $commit by $test: $(grep -m1 -E '%Error|^ERROR|TEST FAILED' "$log")"
  fi
done < "$root/dv/planted/planted_bugs.tsv"
