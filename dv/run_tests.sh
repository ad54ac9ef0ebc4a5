#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

pattern=${1:-}
timeout_s=${TEST_TIMEOUT:-900}
log_dir=build/tests
known_file=dv/known_failures.txt
mkdir -p "$log_dir"

# KNOWN FAILURES
declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=${reason:-no reason given}
  done < "$known_file"
fi

# TEST LIST
names=()
commands=()
declare -A seen=()
for list in dv/*/tests.list; do
  [[ -f $list ]] || continue
  while IFS= read -r line || [[ -n $line ]]; do
    trimmed=${line#"${line%%[![:space:]]*}"}
    [[ -z $trimmed || $trimmed == \#* ]] && continue
    if [[ $trimmed != *:* ]]; then
      echo "$list: line without 'name: command': $line" >&2
      exit 2
    fi
    name=${trimmed%%:*}
    name=${name%"${name##*[![:space:]]}"}
    command=${trimmed#*:}
    command=${command#"${command%%[![:space:]]*}"}
    if [[ -n ${seen[$name]:-} ]]; then
      echo "$list: test $name is also in ${seen[$name]}" >&2
      exit 2
    fi
    seen[$name]=$list
    if [[ -n $pattern && $name != *$pattern* ]]; then
      continue
    fi
    names+=("$name")
    commands+=("$command")
  done < "$list"
done

for name in "${!known[@]}"; do
  [[ -n ${seen[$name]:-} ]] || echo "warning: $known_file names $name, which no tests.list has"
done

# RUN
passed=0
failed=0
known_failed=0
for i in "${!names[@]}"; do
  name=${names[$i]}
  log=$log_dir/$name.log
  start=$SECONDS
  timeout "$timeout_s" bash -c "${commands[$i]}" > "$log" 2>&1
  status=$?
  took=$((SECONDS - start))
  note=""
  [[ $status -eq 124 ]] && note=" (timeout after ${timeout_s} s)"

  if [[ $status -eq 0 ]]; then
    passed=$((passed + 1))
    if [[ -n ${known[$name]:-} ]]; then
      echo "known failure passed  $name (${took} s)"
    else
      echo "PASS  $name (${took} s)"
    fi
  elif [[ -n ${known[$name]:-} ]]; then
    known_failed=$((known_failed + 1))
    echo "known failure  $name: ${known[$name]}$note"
  else
    failed=$((failed + 1))
    echo "FAIL  $name, exit status $status$note, log $log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
done

total=$((passed + failed + known_failed))
[[ $total -eq 0 ]] && echo "no test ran"
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"

[[ $failed -eq 0 && $total -gt 0 ]]
