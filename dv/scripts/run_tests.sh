#!/usr/bin/env bash
set -u

# Usage: run_tests.sh <results> <manifest> <name> runs one entry of the manifest, and
# run_tests.sh --summary <results> <manifest> counts the verdicts of every entry.
summary=0
if [[ ${1:-} == --summary ]]; then
  summary=1
  shift
fi
results=$1
manifest=$2
timeout_s=${TEST_TIMEOUT:-600}
mkdir -p "$results"

# An entry passes when every prerequisite exists, its command exits 0 within the time
# limit, its log reports no error, and the marker (if not -) starts a line of the log.
# The wall and CPU seconds of the command go to <name>.time.
run_one() {
  local name=$1 known=$2 marker=$3 deps=$4 cmd=$5
  local log=$results/$name.log rc=0 verdict=PASS reason=""

  : > "$log"
  rm -f "$results/$name.time"
  if [[ $deps != - ]]; then
    for dep in $deps; do
      if [[ ! -e $dep ]]; then
        echo "missing prerequisite $dep" >> "$log"
        reason="missing prerequisite $dep"
      fi
    done
  fi

  if [[ -z $reason ]]; then
    local TIMEFORMAT='%1R %1U %1S'
    { time timeout --kill-after=10 "$timeout_s" bash -c "$cmd" < /dev/null >> "$log" 2>&1; } \
      2> "$results/$name.time" || rc=$?
    if (( rc == 124 || rc == 137 )); then
      reason="timed out after ${timeout_s} s"
    elif (( rc != 0 )); then
      reason="exit code $rc"
    elif grep -Eq '%Error|^TEST FAILED' "$log"; then
      reason="error reported in log"
    elif [[ $marker != - ]] && ! grep -Eq "^${marker}([[:space:]]|\$)" "$log"; then
      reason="no '$marker' line in log"
    fi
    [[ -n $reason ]] && echo "$reason" >> "$log"
  fi

  [[ -n $reason ]] && verdict=FAIL
  if [[ $known == 1 ]]; then
    verdict=KNOWN-$verdict
  fi
  echo "$verdict" > "$results/$name.status"
  if [[ -n $reason ]]; then
    echo "$verdict $name ($reason, see $log)"
  else
    echo "$verdict $name"
  fi
}

# RUN
# Manifest fields are tab separated: name, known-fail flag, marker, prerequisites, command.
if (( ! summary )); then
  wanted=$3
  while IFS=$'\t' read -r name known marker deps cmd; do
    name=${name#"${name%%[![:space:]]*}"}
    [[ $name != "$wanted" ]] && continue
    if [[ -z ${cmd:-} ]]; then
      echo "FAIL $name (no command defined)"
      echo "FAIL" > "$results/$name.status"
    else
      run_one "$name" "$known" "$marker" "$deps" "$cmd"
    fi
    exit 0
  done < "$manifest"
  echo "FAIL $wanted (not in $manifest)"
  echo "FAIL" > "$results/$wanted.status"
  exit 0
fi

# SUMMARY
# An entry without a status never ran, because a prerequisite failed to build, and it
# counts as failed unless it is a known issue.
passed=0
failed=0
known_failed=0
known_passed=0
entries=0
while IFS=$'\t' read -r name known _; do
  name=${name#"${name%%[![:space:]]*}"}
  [[ -z $name ]] && continue
  entries=$((entries + 1))
  if [[ -f $results/$name.status ]]; then
    status=$(< "$results/$name.status")
  else
    status=FAIL
    [[ $known == 1 ]] && status=KNOWN-FAIL
    echo "$status $name (not run, a prerequisite failed to build)"
  fi
  case $status in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-FAIL) known_failed=$((known_failed + 1)) ;;
    KNOWN-PASS) known_passed=$((known_passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$manifest"

if (( entries == 0 )); then
  echo "no check selected"
fi
if (( known_failed + known_passed > 0 )); then
  echo "known issues: $known_failed known-fail, $known_passed known-pass"
fi
echo "$passed passed, $failed failed"
echo "$passed passed, $failed failed" > "$results/summary"

(( failed == 0 && entries > 0 ))
