#!/usr/bin/env bash
# Deliberate test bugs: one row of mutants.tsv is applied to its own copy of the design taken by
# git archive, never to the checkout, and the row's test or equivalence check is run there.
# Usage: run_mutant.sh <id> <output folder>, or run_mutant.sh --counts <results> "<units left out>"
# to count the verdicts of a make mutants run.
set -u
root=$(git rev-parse --show-toplevel)
table=$root/dv/mutants/mutants.tsv

# COUNTS
# A row of a unit left out counts as not run and still to come. A row that was run but left no
# verdict, or could not run, counts as not run too, and its own entry has failed already.
if [[ ${1:-} == --counts ]]; then
  awk -F'\t' -v results="$2" -v later=" $3 " '
    $1 ~ /^#/ || $1 == "id" || NF < 8 { next }
    index(later, " " $2 " ") {
      later_rows++
      if (!($2 in later_seen)) units = units " " $2
      later_seen[$2]
      next
    }
    {
      verdict = ""
      log_file = results "/mutant-" $1 ".log"
      while ((getline text < log_file) > 0) {
        if (text ~ /^MUTANT /) verdict = text
      }
      close(log_file)
      if (verdict ~ /^MUTANT KILLED/) killed++
      else if (verdict ~ /^MUTANT EQUIVALENT/) equivalent++
      else if (verdict ~ /^MUTANT WAIVED/) waived++
      else if (verdict ~ /^MUTANT SURVIVED/) survived++
      else { failed_rows++; failed_ids = failed_ids " " $1 }
    }
    END {
      printf "mutants: %d killed, %d equivalent, %d waived, %d survived, %d not run\n",
        killed, equivalent, waived, survived, later_rows + failed_rows
      if (later_rows) printf "mutants still to come: %d, in%s\n", later_rows, units
      if (failed_rows) printf "mutants that could not run:%s\n", failed_ids
    }' "$table"
  exit 0
fi

id=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
jobs=${MUTANT_JOBS:-1}
test_timeout=${MUTANT_TEST_TIMEOUT:-600}
cxx_flags=${MUTANT_CXX_FLAGS:-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1}
ccache_dir=${MUTANT_CCACHE_DIR:-$out/ccache}
parent_sim=${MUTANT_PARENT_SIM:-}
formal_timeout=${MUTANT_FORMAL_TIMEOUT:-900}

# The verdict line must not look like a failed check to run_tests.sh, so tool prefixes are dropped.
verdict() {
  printf 'MUTANT %s\n' "$(printf '%s' "$*" | sed -e 's/%\(Error\|Fatal\|Warning\)[-A-Z]*: *//g')"
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  verdict "NOT RUN: no row $id in $table"
  exit 1
fi
IFS=$'\t' read -r _ unit _ file line old new test waiver _ <<< "$row"

# COPY
copy=$out/$id
rm -rf "$copy" && mkdir -p "$copy/tree"
git -C "$root" archive HEAD Makefile rtl dv syn include | tar -x -C "$copy/tree"
echo "$id ($unit): $file line $line at $(git -C "$root" rev-parse --short HEAD)"

# FAULT
# The old text is replaced once, on the line holding it that is nearest the recorded line, so
# that edits elsewhere in the file do not move the fault. A tie or a missing text is an error.
target=$copy/tree/$file
if ! awk -v old="$old" -v new="$new" -v want="$line" '
  { text[NR] = $0 }
  index($0, old) {
    distance = NR > want ? NR - want : want - NR
    if (best == "" || distance < best) { best = distance; at = NR; ties = 0 }
    else if (distance == best) ties++
  }
  END {
    if (at == "" || ties) exit 1
    for (n = 1; n <= NR; n++) {
      if (n == at) {
        start = index(text[n], old)
        text[n] = substr(text[n], 1, start - 1) new substr(text[n], start + length(old))
        print "applied at line " n > "/dev/stderr"
      }
      print text[n]
    }
  }' "$target" > "$target.new" 2> "$copy/apply.log"; then
  verdict "NOT RUN: old text not found once near line $line of $file"
  exit 1
fi
mv "$target.new" "$target"
cat "$copy/apply.log"
if cmp -s "$target" <(git -C "$root" show "HEAD:$file"); then
  verdict "NOT RUN: the new text leaves $file unchanged"
  exit 1
fi

# EQUIVALENCE PROOF
# The row's eqy file names the gold sources under gold/ and the mutated ones under gate/.
if [[ $test == eqy ]]; then
  mkdir -p "$copy/eqy"
  git -C "$root" archive HEAD rtl | tar -x -C "$copy/eqy" && mv "$copy/eqy/rtl" "$copy/eqy/gold"
  cp -r "$copy/tree/rtl" "$copy/eqy/gate"
  cp "$root/dv/mutants/$id.eqy" "$copy/eqy/$id.eqy"
  if (cd "$copy/eqy" && eqy -f "$id.eqy" > eqy.log 2>&1) && grep -q 'PASS' "$copy/eqy/eqy.log"; then
    verdict "EQUIVALENT: eqy proves $file unchanged at its ports"
    exit 0
  fi
  verdict "SURVIVED: eqy found no proof, see $copy/eqy/eqy.log"
  exit 1
fi

# PROOF
# A row whose test names a proof of make formal, as formal-<proof>, runs that proof on the copy.
# A failed assertion with its counterexample is a kill, as a failed check of a test is. A
# proof that ends without a verdict or at the time limit is no kill.
run_proof() {
  local proof=${test#formal-} entry sby_file task failed
  entry=$(grep -o -E "(^|[[:space:]])$proof:[a-z0-9_]+:[a-z0-9_]+" "$root/dv/formal/formal.mk" | head -n 1)
  if [[ -z $entry ]]; then
    verdict "NOT RUN: no proof $proof in dv/formal/formal.mk"
    exit 1
  fi
  IFS=: read -r _ sby_file task <<< "${entry//[[:space:]]/}"
  (cd "$copy/tree" && timeout --kill-after=10 "$formal_timeout" \
    sby -f -d "$copy/formal" "dv/formal/$sby_file.sby" "$task") < /dev/null > "$copy/formal.log" 2>&1
  failed=$(grep -m1 -o 'failed assertion [^ ]*' "$copy/formal.log")
  if grep -q 'DONE (FAIL' "$copy/formal.log" && [[ -n $failed ]]; then
    verdict "KILLED by $test: $failed"
    exit 0
  elif ! grep -q 'DONE (PASS' "$copy/formal.log"; then
    verdict "NOT RUN: $test gave no verdict, see $copy/formal.log"
    exit 1
  fi
  result="SURVIVED: $test passed"
}

# TEST
# The copy builds alone at the given jobs, outside the calling make's job pool. Its compiles
# go through the given compiler cache, which the unchanged files of the copy hit, and with a
# parent build named, objcache.sh picks the flags per copy.
run_test() {
  objcache=()
  if [[ -n $parent_sim ]] && command -v ccache > /dev/null; then
    objcache=(OBJCACHE="$copy/tree/dv/mutants/objcache.sh")
  fi
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL MUTANT_PARENT_SIM="$parent_sim" make -C "$copy/tree" \
    --no-print-directory BUILD_DIR=build JOBS="$jobs" TEST_TIMEOUT="$test_timeout" \
    SIM_CXX_FLAGS="$cxx_flags" SIM_CCACHE_DIR="$ccache_dir" "${objcache[@]}" \
    "test-$test" < /dev/null > "$copy/make.log" 2>&1
  log=$copy/tree/build/results/$test.log
  status=$(cat "$copy/tree/build/results/$test.status" 2> /dev/null)
  message=$(grep -m1 -E '%Error|%Fatal|^ERROR|TEST FAILED|Assertion failed|watchdog' "$log" 2> /dev/null)

  # The logs stay and the objects go, as every copy holds a whole testbench build. A survivor
  # keeps its build, so that other tests can be run on it by hand.
  if [[ $status != PASS ]]; then
    rm -rf "$copy/tree/build/sim"
  fi

  # VERDICT
  # A build failure or the wall-clock limit is never a kill. A kill is a failed check, an
  # assertion or the cycle watchdog of the test.
  if [[ -z $status ]] || grep -q 'missing prerequisite' "$log" 2> /dev/null; then
    verdict "NOT RUN: the copy did not build, see $copy/make.log"
    exit 1
  elif [[ $status == KNOWN-* ]]; then
    verdict "NOT RUN: $test is a known issue"
    exit 1
  elif grep -q 'timed out after' "$log"; then
    result="SURVIVED: $test reached the wall-clock limit, which is no kill"
  elif [[ $status == FAIL && -n $message ]]; then
    verdict "KILLED by $test: $message"
    exit 0
  elif [[ $status == FAIL ]]; then
    verdict "NOT RUN: $test failed without a check message, see $log"
    exit 1
  else
    result="SURVIVED: $test passed"
  fi
}

if [[ $test == formal-* ]]; then
  run_proof
else
  run_test
fi

waivers=$(awk -F'\t' '$1 !~ /^#/ && $1 != "id" && NF >= 9 && $9 != "-" && $9 != ""' "$table" | wc -l)
if [[ -n $waiver && $waiver != - ]] && (( waivers > 2 )); then
  verdict "$result, and its waiver does not count because the table waives $waivers rows"
  exit 1
elif [[ -n $waiver && $waiver != - ]]; then
  verdict "WAIVED ($result): $waiver"
  exit 0
fi
verdict "$result"
exit 1
