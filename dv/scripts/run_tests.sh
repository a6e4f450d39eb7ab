#!/usr/bin/env bash
set -u

results=$1
manifest=$2
timeout_s=${TEST_TIMEOUT:-600}
max_jobs=${TEST_JOBS:-1}
mkdir -p "$results"

# An entry passes when every prerequisite exists, its command exits 0 within the time
# limit, its log reports no error, and the marker (if not -) starts a line of the log.
run_one() {
  local name=$1 known=$2 marker=$3 deps=$4 cmd=$5
  local log=$results/$name.log rc=0 verdict=PASS reason=""

  : > "$log"
  if [[ $deps != - ]]; then
    for dep in $deps; do
      if [[ ! -e $dep ]]; then
        echo "missing prerequisite $dep" >> "$log"
        reason="missing prerequisite $dep"
      fi
    done
  fi

  if [[ -z $reason ]]; then
    timeout --kill-after=10 "$timeout_s" bash -c "$cmd" < /dev/null >> "$log" 2>&1 || rc=$?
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
names=()
while IFS=$'\t' read -r name known marker deps cmd; do
  name=${name#"${name%%[![:space:]]*}"}
  [[ -z $name ]] && continue
  if [[ -z ${cmd:-} ]]; then
    echo "FAIL $name (no command defined)"
    echo "FAIL" > "$results/$name.status"
    names+=("$name")
    continue
  fi
  rm -f "$results/$name.status"
  names+=("$name")
  while (( $(jobs -rp | wc -l) >= max_jobs )); do
    wait -n
  done
  run_one "$name" "$known" "$marker" "$deps" "$cmd" &
done < "$manifest"
wait

# SUMMARY
passed=0
failed=0
known_failed=0
known_passed=0
for name in "${names[@]}"; do
  status=$(cat "$results/$name.status" 2>/dev/null || echo FAIL)
  case $status in
    PASS) passed=$((passed + 1)) ;;
    KNOWN-FAIL) known_failed=$((known_failed + 1)) ;;
    KNOWN-PASS) known_passed=$((known_passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

if (( ${#names[@]} == 0 )); then
  echo "no check selected"
fi
if (( known_failed + known_passed > 0 )); then
  echo "known issues: $known_failed known-fail, $known_passed known-pass"
fi
echo "$passed passed, $failed failed"

(( failed == 0 && ${#names[@]} > 0 ))
