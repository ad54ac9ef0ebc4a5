#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

pattern=${1:-}
jobs=${TEST_JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-900}
image_timeout_s=${IMAGE_TIMEOUT:-3600}
out=$(realpath -m "${OUT:-build}")
log_dir=$out/tests
known_file=dv/known_failures.txt
mkdir -p "$log_dir"

# COVERAGE
# With COVERAGE=1 every image is built with coverage counters and every test
# writes its counts under $cover_dir/<test>, where make coverage reads them. A
# test that passes without writing them fails. The proof harness simulations
# are built by the formal Makefile without counters and write none.
coverage=${COVERAGE:-0}
cover_dir=$out/coverage
uncounted_lists=" dv/formal/tests.list "
[[ $coverage == 1 && -z $pattern ]] && rm -rf "$cover_dir"

# Variables of a calling make would override the per-folder OUT below.
unset OUT BUILD MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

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
counted=()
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
    if [[ -n $pattern && ! $name =~ $pattern ]]; then
      continue
    fi
    names+=("$name")
    commands+=("$command")
    if [[ $coverage == 1 && $uncounted_lists != *" $list "* ]]; then
      counted+=(1)
    else
      counted+=(0)
    fi
  done < "$list"
done

for name in "${!known[@]}"; do
  [[ -n ${seen[$name]:-} ]] || echo "warning: $known_file names $name, which no tests.list has"
done

# IMAGES
# A make test gets OUT and BUILD in its own folder under $out, and its image
# is built first by the folder's build goal with the same variables. Two tests
# share an image when make would run the same build commands for them, so one
# job alone compiles each image.
folders=()
images=()
image_commands=()
image_folders=()
image_tests=()  # indices of the tests that run each image
declare -A image_of_key=()
declare -A image_of_command=()

folder_env() {
  [[ -n $1 ]] && echo "OUT=$out/$1" "BUILD=$out/$1"
  echo "COVERAGE=$coverage"
}

for i in "${!names[@]}"; do
  folders[i]=""
  images[i]=""
  mapfile -t words < <(xargs printf '%s\n' <<< "${commands[$i]}")
  [[ ${words[0]:-} == make ]] || continue

  build=(make)
  for ((w = 1; w < ${#words[@]}; w++)); do
    word=${words[w]}
    if [[ $word == -C || $word == -f ]]; then
      [[ $word == -C ]] && folders[i]=${words[w + 1]:-}
      build+=("$word" "${words[w + 1]:-}")
      w=$((w + 1))
    elif [[ $word == -* || $word == *=* ]]; then
      build+=("$word")
    fi
  done
  build+=(build)
  build_text=$(printf '%q ' "${build[@]}")

  if [[ -z ${image_of_command[$build_text]:-} ]]; then
    key=$(env $(folder_env "${folders[i]}") "${build[@]}" -n -B 2>&1)
    if [[ -z ${image_of_key[$key]:-} ]]; then
      image_of_key[$key]=${#image_commands[@]}
      image_commands+=("$build_text")
      image_folders+=("${folders[i]}")
      image_tests+=("")
    fi
    image_of_command[$build_text]=${image_of_key[$key]}
  fi
  images[i]=${image_of_command[$build_text]}
  image_tests[images[i]]+=" $i"
done

# RUN
# run_batch KIND LIMIT INDEX... starts launch_KIND for each index, LIMIT at a
# time, and calls finish_KIND with the index, exit status and seconds of each
# job as it ends.
declare -A job_index=()
declare -A job_start=()

reap() {
  local kind=$1 pid="" status
  wait -n -p pid
  status=$?
  [[ -n $pid && -n ${job_index[$pid]:-} ]] || return 0
  "finish_$kind" "${job_index[$pid]}" "$status" $((SECONDS - job_start[$pid]))
  unset "job_index[$pid]" "job_start[$pid]"
}

run_batch() {
  local kind=$1 limit=$2 index
  shift 2
  for index in "$@"; do
    while ((${#job_index[@]} >= limit)); do reap "$kind"; done
    "launch_$kind" "$index"
    job_index[$!]=$index
    job_start[$!]=$SECONDS
  done
  while ((${#job_index[@]} > 0)); do reap "$kind"; done
}

launch() {
  local folder=$1 command=$2 log=$3 counts=${4:-} limit=${5:-$timeout_s}
  env $(folder_env "$folder") ${counts:+COVER_DIR=$counts} timeout -k 10 "$limit" bash -c "$command" > "$log" 2>&1 < /dev/null &
}

trap 'kill ${!job_index[*]} 2> /dev/null; exit 130' INT TERM

passed=0
failed=0
known_failed=0

report() {
  local name=$1 status=$2 took=$3 log=$4 why=$5
  local note=""
  [[ $status -eq 124 ]] && note=" (timeout)"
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
    echo "FAIL  $name, $why$note, log $log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
}

# Images that most tests wait for are built first. A build takes two cores,
# because Verilator compiles with -j 2. A top-level image with coverage
# counters compiles one large file for over ten minutes on a busy machine, so
# builds have a limit of their own.
launch_image() {
  launch "${image_folders[$1]}" "${image_commands[$1]}" "$log_dir/image_$1.log" "" "$image_timeout_s"
}

image_built=()
finish_image() {
  local k=$1 status=$2 i
  image_built[k]=$status
  [[ $status -eq 0 ]] && return
  for i in ${image_tests[k]}; do
    report "${names[i]}" "$status" 0 "$log_dir/image_$k.log" "image did not build, exit status $status"
  done
}

image_order=()
while read -r _ k; do
  image_order+=("$k")
done < <(for k in "${!image_commands[@]}"; do
  set -- ${image_tests[k]}
  echo "$# $k"
done | sort -k1,1nr -k2,2n)
run_batch image $((jobs > 1 ? jobs / 2 : 1)) "${image_order[@]}"

# A test passes with exit status 0 and some output.
launch_test() {
  local counts=""
  if [[ ${counted[$1]} == 1 ]]; then
    counts=$cover_dir/${names[$1]}
    rm -rf "$counts"
    mkdir -p "$counts"
  fi
  launch "${folders[$1]}" "${commands[$1]}" "$log_dir/${names[$1]}.log" "$counts"
}

finish_test() {
  local i=$1 status=$2 took=$3
  local log=$log_dir/${names[i]}.log
  local why="exit status $status"
  if [[ $status -eq 0 && ! -s $log ]]; then
    status=1
    why="no output"
  elif [[ $status -eq 0 && ${counted[i]} == 1 ]] \
    && ! compgen -G "$cover_dir/${names[i]}/*.dat" > /dev/null; then
    status=1
    why="no coverage counts in $cover_dir/${names[i]}"
  fi
  report "${names[i]}" "$status" "$took" "$log" "$why"
}

runnable=()
for i in "${!names[@]}"; do
  [[ -z ${images[i]} || ${image_built[images[i]]} -eq 0 ]] && runnable+=("$i")
done
run_batch test "$jobs" "${runnable[@]}"

total=$((passed + failed + known_failed))
[[ $total -eq 0 ]] && echo "no test ran"
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"

[[ $failed -eq 0 && $total -gt 0 ]]
