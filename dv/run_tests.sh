#!/usr/bin/env bash
set -euo pipefail

# SETTINGS
: "${SIM_RUN:?set by the Makefile}"
: "${SIM_V6:?set by the Makefile}"
: "${SIM_RANDOM_START:?set by the Makefile}"
: "${VLT_BUILD:?set by the Makefile}"
: "${VLT_RUN:?set by the Makefile}"
: "${VLT_V6:?set by the Makefile}"
: "${VLT_RANDOM_START:?set by the Makefile}"
TEST_LIST=${TEST_LIST:-dv/tests/tests.txt}
KNOWN_FAILING=${KNOWN_FAILING:-dv/tests/known_failing.txt}
TEST_BUILD_DIR=${TEST_BUILD_DIR:-build/tests}
TEST_JOBS=${TEST_JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-600}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}
SIM_ONLY=${SIM_ONLY:-0}

# One job in its own folder: run its command, keep the log and exit code.
if [[ ${1:-} == --job ]]; then
  job_dir=$2

  # A Verilator run waits for its build, which was queued ahead of it. A build
  # that failed or timed out leaves its tests unrun.
  if [[ -f $job_dir/build ]]; then
    build_dir=$(cat "$job_dir/build")
    give_up=$(($(date +%s) + BUILD_TIMEOUT + 60))
    while [[ ! -f $build_dir/exit_code ]] && (($(date +%s) < give_up)); do sleep 2; done
    if [[ $(cat "$build_dir/exit_code" 2>/dev/null) != 0 ]]; then
      echo "build failed, see $build_dir/log" >"$job_dir/log"
      echo 0 >"$job_dir/milliseconds"
      echo build >"$job_dir/exit_code"
      exit 0
    fi
  fi

  start=$(date +%s%N)
  set +e
  limit=$TEST_TIMEOUT
  [[ $job_dir == */verilator-build/* ]] && limit=$BUILD_TIMEOUT
  timeout --kill-after=10 "$limit" bash "$job_dir/command.sh" >"$job_dir/log" 2>&1 </dev/null
  code=$?
  set -e
  end=$(date +%s%N)
  echo $(((end - start) / 1000000)) >"$job_dir/milliseconds"
  echo "$code" >"$job_dir/exit_code"
  exit 0
fi

die() {
  echo "run_tests: $*" >&2
  exit 2
}

fill() {
  local text=$1 pair
  shift
  for pair in "$@"; do
    text=${text//@${pair%%=*}@/${pair#*=}}
  done
  printf '%s\n' "$text"
}

# Bytes of every source a file list names, following -f
source_bytes() {
  local list=$1 word take=0 total=0
  [[ -f $list ]] || { echo 0; return; }
  for word in $(sed -e 's://.*$::' -e 's:#.*$::' "$list"); do
    if ((take)); then
      total=$((total + $(source_bytes "$word")))
      take=0
    elif [[ $word == -f ]]; then
      take=1
    elif [[ $word != [-+]* && -f $word ]]; then
      total=$((total + $(wc -c <"$word")))
    fi
  done
  echo "$total"
}

# TEST LIST
[[ -f $TEST_LIST ]] || die "missing test list $TEST_LIST"
[[ -f $KNOWN_FAILING ]] || die "missing known-issue list $KNOWN_FAILING"

names=()
tops=()
file_lists=()
variants=()
seeds=()
starts=()
plusargs=()
declare -A seen_names=()
line_number=0

while IFS= read -r line || [[ -n $line ]]; do
  line_number=$((line_number + 1))
  line=${line%%#*}
  [[ -z ${line//[[:space:]]/} ]] && continue
  read -r -a fields <<<"$line"
  where="$TEST_LIST:$line_number"
  ((${#fields[@]} >= 6)) || die "$where: expected name, top, file list, variant, seed and start"
  name=${fields[0]}
  [[ $name =~ ^[A-Za-z0-9_.-]+$ ]] || die "$where: bad test name '$name'"
  [[ -z ${seen_names[$name]:-} ]] || die "$where: test '$name' listed twice"
  seen_names[$name]=1
  [[ ${fields[1]} =~ ^[A-Za-z_][A-Za-z0-9_]*$ ]] || die "$where: bad top '${fields[1]}'"
  [[ ${fields[3]} == V4 || ${fields[3]} == V6 ]] || die "$where: variant must be V4 or V6"
  [[ ${fields[4]} =~ ^[1-9][0-9]*$ ]] || die "$where: seed must be a positive integer"
  [[ ${fields[5]} == reset || ${fields[5]} =~ ^random:[A-Za-z_][A-Za-z0-9_]*$ ]] ||
    die "$where: start must be reset or random:MODULE"
  extra=("${fields[@]:6}")
  for argument in "${extra[@]}"; do
    [[ $argument == +* ]] || die "$where: plusarg '$argument' does not start with +"
  done
  names+=("$name")
  tops+=("${fields[1]}")
  file_lists+=("${fields[2]}")
  variants+=("${fields[3]}")
  seeds+=("${fields[4]}")
  starts+=("${fields[5]}")
  plusargs+=("${extra[*]}")
done <"$TEST_LIST"

((${#names[@]} > 0)) || die "no test in $TEST_LIST"

declare -A known_reason=()
line_number=0
while IFS= read -r line || [[ -n $line ]]; do
  line_number=$((line_number + 1))
  [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
  read -r name reason <<<"$line"
  [[ -n ${seen_names[$name]:-} ]] || die "$KNOWN_FAILING:$line_number: '$name' is not in $TEST_LIST"
  [[ -n ${reason:-} ]] || die "$KNOWN_FAILING:$line_number: '$name' has no reason"
  known_reason[$name]=$reason
done <"$KNOWN_FAILING"

# JOB FOLDERS
rm -rf "$TEST_BUILD_DIR/sim" "$TEST_BUILD_DIR/verilator"
mkdir -p "$TEST_BUILD_DIR/sim" "$TEST_BUILD_DIR/verilator" "$TEST_BUILD_DIR/verilator-build"

first_jobs=()
build_jobs=()
second_jobs=()
declare -A build_of_key=()
declare -A build_bytes=()

for index in "${!names[@]}"; do
  name=${names[$index]}
  top=${tops[$index]}
  files=${file_lists[$index]}
  seed=${seeds[$index]}
  start=${starts[$index]}

  sim_options=""
  vlt_build_options=""
  vlt_run_options=""
  if [[ ${variants[$index]} == V6 ]]; then
    sim_options=$SIM_V6
    vlt_build_options=$VLT_V6
  fi
  if [[ $start == random:* ]]; then
    sim_options+=" $(fill "$SIM_RANDOM_START" "SEED=$seed" "MODULE=${start#random:}")"
    vlt_run_options=$VLT_RANDOM_START
  fi

  # Simulator run
  job_dir=$TEST_BUILD_DIR/sim/$name
  mkdir -p "$job_dir"
  if [[ -f $files ]]; then
    fill "$SIM_RUN" "SEED=$seed" "FILES=$files" "TOP=$top" "OPTIONS=$sim_options" \
      "PLUSARGS=${plusargs[$index]} +seed=$seed" >"$job_dir/command.sh"
  else
    echo "echo 'missing file list $files'; exit 1" >"$job_dir/command.sh"
  fi
  first_jobs+=("$job_dir")

  [[ $SIM_ONLY == 1 ]] && continue

  # Verilator build, shared by tests of one top, file list and variant
  key=$(printf '%s %s %s' "$top" "$files" "${variants[$index]}" | md5sum | cut -c1-10)
  build_dir=$TEST_BUILD_DIR/verilator-build/$top-${variants[$index]}-$key
  if [[ -z ${build_of_key[$key]:-} ]]; then
    build_of_key[$key]=$build_dir
    mkdir -p "$build_dir"
    rm -f "$build_dir/exit_code" "$build_dir/log"
    if [[ -f $files ]]; then
      fill "$VLT_BUILD" "DIR=$build_dir/obj" "FILES=$files" "TOP=$top" \
        "OPTIONS=$vlt_build_options" >"$build_dir/command.sh"
    else
      echo "echo 'missing file list $files'; exit 1" >"$build_dir/command.sh"
    fi
    build_bytes[$key]=$(source_bytes "$files")
    build_jobs+=("${build_bytes[$key]} $build_dir")
  fi

  # Verilator run
  job_dir=$TEST_BUILD_DIR/verilator/$name
  mkdir -p "$job_dir"
  fill "$VLT_RUN" "DIR=$build_dir/obj" "TOP=$top" "SEED=$seed" "OPTIONS=$vlt_run_options" \
    "PLUSARGS=${plusargs[$index]} +seed=$seed" >"$job_dir/command.sh"
  echo "$build_dir" >"$job_dir/build"
  second_jobs+=("${build_bytes[$key]} $job_dir")
done

# RUNS
run_jobs() {
  printf '%s\n' "$@" | xargs -P "$TEST_JOBS" -I{} bash "$0" --job {}
}

# Builds start first, largest sources first, since the top-level builds take
# longest. Each Verilator run follows in the same queue and waits for its build,
# so the runs overlap the simulator jobs and the last builds. The runs of the
# smallest builds go first, which keeps waiting runs from holding every slot.
if ((${#build_jobs[@]} > 0)); then
  mapfile -t build_jobs < <(printf '%s\n' "${build_jobs[@]}" | sort -s -k1,1nr | cut -d' ' -f2-)
  mapfile -t second_jobs < <(printf '%s\n' "${second_jobs[@]}" | sort -s -k1,1n | cut -d' ' -f2-)
fi
echo "run_tests: ${#names[@]} tests, $TEST_JOBS jobs, logs in $TEST_BUILD_DIR"
run_jobs "${build_jobs[@]}" "${first_jobs[@]}" "${second_jobs[@]}"

kinds=(sim verilator)
[[ $SIM_ONLY == 1 ]] && kinds=(sim)

# REPORT
passed=0
failed=0
known_failed=0
known_passed=0

verdict() {
  local job_dir=$1 top=$2 code
  code=$(cat "$job_dir/exit_code" 2>/dev/null || echo none)
  case $code in
    0) ;;
    124 | 137) echo "timed out after $TEST_TIMEOUT s"; return ;;
    build) echo "build failed"; return ;;
    none) echo "did not run"; return ;;
    *) echo "exit code $code"; return ;;
  esac
  if grep -q "TEST FAILED" "$job_dir/log"; then
    echo "printed TEST FAILED"
  elif ! grep -Eq "TEST PASSED $top([[:space:]]|$)" "$job_dir/log"; then
    echo "no TEST PASSED line"
  fi
}

for index in "${!names[@]}"; do
  name=${names[$index]}
  for kind in "${kinds[@]}"; do
    job_dir=$TEST_BUILD_DIR/$kind/$name
    problem=$(verdict "$job_dir" "${tops[$index]}")
    seconds=$(awk -v ms="$(cat "$job_dir/milliseconds" 2>/dev/null || echo 0)" \
      'BEGIN { printf "%.1f", ms / 1000 }')
    if [[ -n ${known_reason[$name]:-} ]]; then
      if [[ -n $problem ]]; then
        known_failed=$((known_failed + 1))
        printf 'KNOWN %-9s %-32s %6s s  %s (known issue: %s)\n' "$kind" "$name" "$seconds" \
          "$problem" "${known_reason[$name]}"
      else
        known_passed=$((known_passed + 1))
        printf 'KNOWN %-9s %-32s %6s s  passes, listed as a known issue\n' "$kind" "$name" "$seconds"
      fi
    elif [[ -n $problem ]]; then
      failed=$((failed + 1))
      printf 'FAIL  %-9s %-32s %6s s  %s, log %s/log\n' "$kind" "$name" "$seconds" "$problem" "$job_dir"
    else
      passed=$((passed + 1))
      printf 'PASS  %-9s %-32s %6s s\n' "$kind" "$name" "$seconds"
    fi
  done
done

if ((known_failed + known_passed > 0)); then
  echo "known issues: $known_failed runs failed, $known_passed passed"
fi
echo "$passed passed, $failed failed"
((failed == 0))
