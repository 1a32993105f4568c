#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$root/dv/mutants/waivers.tsv}
tests=$root/dv/tests/tests.txt
known=$root/dv/tests/known_failing.txt
work=${MUTANT_WORK:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}

die() {
  echo "mutants: $*" >&2
  exit 2
}

[[ -f $table ]] || die "missing $table"
[[ -f $tests ]] || die "missing $tests"

# LINE SEARCH
# A row's line is found by its text, with runs of blanks taken as one space so
# that reformatting keeps the row. Text that occurs more than once must be at
# the recorded line, since the nearest copy can be another statement.
locate() {
  local path=$1 line=$2 old=$3
  OLD=$old awk -v line="$line" '
    function squeeze(text) { gsub(/[ \t]+/, " ", text); gsub(/^ | $/, "", text); return text }
    BEGIN { old = squeeze(ENVIRON["OLD"]) }
    squeeze($0) == old { copies++; found = NR; if (NR == line) exact = 1 }
    END { if (exact) print line; else if (copies == 1) print found; else if (copies > 1) print "ambiguous" }' "$path"
}

# Every source a file list names, following -f
sources_of() {
  local list=$1 word take=0
  [[ -f $list ]] || return 0
  for word in $(sed -e 's://.*$::' -e 's:#.*$::' "$list"); do
    if ((take)); then
      sources_of "$word"
      take=0
    elif [[ $word == -f ]]; then
      take=1
    elif [[ $word != [-+]* ]]; then
      echo "$word"
    fi
  done
}

# Where the row applies: prints the line number, or a problem word
check_row() {
  local file=$1 line=$2 old=$3 test=$4 list sources found
  list=$(awk -v test="$test" '$1 == test { print $3 }' "$tests")
  [[ -n $list ]] || { echo no-test; return; }
  # A test that fails without the fault cannot kill it
  if [[ -f $known ]] && awk -v test="$test" '$1 == test { found = 1 } END { exit !found }' "$known"; then
    echo known-failing
    return
  fi
  sources=$(sources_of "$list")
  grep -qxF "$file" <<<"$sources" || { echo not-in-test; return; }
  [[ -f $file ]] || { echo gone; return; }
  found=$(locate "$file" "$line" "$old")
  [[ -n $found ]] || { echo gone; return; }
  echo "$found"
}

# ONE MUTANT IN ITS OWN COPY OF THE REPOSITORY
if [[ ${1:-} == --one ]]; then
  id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$copy/rtl"
  for item in "$root"/*; do
    name=${item##*/}
    [[ $name == rtl || $name == build ]] || ln -s "$item" "$copy/$name"
  done

  found=$(cd "$copy" && check_row "$file" "$line" "$old" "$test")
  if [[ ! $found =~ ^[0-9]+$ ]]; then
    echo "$id $found"
    exit 0
  fi
  python3 - "$copy/$file" "$found" "$new" <<'PY'
import sys
path, number, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
current = lines[number - 1]
indent = current[:len(current) - len(current.lstrip())]
if " ".join(current.split()) == " ".join(text.split()):
    sys.exit(f"{path}:{number}: the fault leaves the line unchanged")
lines[number - 1] = indent + text
open(path, "w").write("\n".join(lines))
PY
  awk -v test="$test" '$1 == test' "$tests" >"$copy/test.txt"
  : >"$copy/known.txt"

  start=$(date +%s)
  (cd "$copy" && make --no-print-directory test SIM_ONLY=1 TEST_LIST=test.txt \
    KNOWN_FAILING=known.txt TEST_BUILD_DIR=build-tests TEST_JOBS=1) >"$copy/log" 2>&1 || true
  seconds=$(($(date +%s) - start))

  # Only a test that built and then failed is a kill. A compile or
  # elaboration error, a wall-clock time-out, a crash or a missing simulator is
  # not, and neither is an exit status other than the failing status 1.
  job=$copy/build-tests/sim/$test
  code=$(cat "$job/exit_code" 2>/dev/null || echo none)
  first=""
  if [[ -f $job/log ]]; then
    first=$(grep -m1 -E 'TEST FAILED|^ERROR|^FATAL|: error:' "$job/log" | cut -c1-160 || true)
  fi
  if [[ $code == none || ! -f $job/log ]]; then
    verdict=not-run
  elif grep -qE '^[^ ]+:[0-9]+:([0-9]+:)? error:' "$job/log"; then
    verdict=build-error
  elif [[ $code == 124 || $code == 137 ]]; then
    verdict=timeout
  elif [[ $code == 0 ]] && grep -qE "^PASS +sim +$test " "$copy/log"; then
    verdict=survived
  elif [[ $code == 0 || $code == 1 ]] && grep -qE "^FAIL +sim +$test " "$copy/log" &&
    grep -qE 'TEST FAILED|^(ERROR|FATAL)' "$job/log"; then
    verdict=killed
  elif [[ $code =~ ^[0-9]+$ ]] && ((code >= 128)); then
    verdict=crash
  else
    verdict=not-run
  fi
  echo "$id $verdict $seconds s, line $found${first:+, $first}"
  exit 0
fi

# ROWS
rows=()
declare -A row_test=()
while IFS=$'\t' read -r id file line kind old new test; do
  [[ $id == id ]] && continue
  [[ -n $id ]] || continue
  if [[ -n ${MUTANT_FILES:-} ]] && [[ " $MUTANT_FILES " != *" $file "* ]]; then
    continue
  fi
  if [[ -n ${MUTANT_IDS:-} ]] && [[ " $MUTANT_IDS " != *" $id "* ]]; then
    continue
  fi
  [[ -n $file && -n $line && -n $old && -n $new && -n $test ]] || die "row $id has an empty field"
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
  row_test[$id]=$test
done <"$table"
((${#rows[@]} > 0)) || die "no rows selected"

# DRY CHECK OF THE LINES
if [[ ${1:-} == --check ]]; then
  bad=0
  cd "$root"
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id file line old new test <<<"$row"
    found=$(check_row "$file" "$line" "$old" "$test")
    if [[ $found =~ ^[0-9]+$ ]]; then
      printf '%-4s live    %s:%s  %s\n' "$id" "$file" "$found" "$test"
    else
      printf '%-4s %-7s %s:%s  %s\n' "$id" "$found" "$file" "$line" "$test"
      bad=$((bad + 1))
    fi
  done
  echo "mutants: ${#rows[@]} rows, $bad not applicable"
  ((bad == 0))
  exit
fi

# RUNS
mkdir -p "$work"
rm -f "$work/results.txt"
start=$(date +%s)
printf '%s\n' "${rows[@]}" |
  xargs -P "$jobs" -d '\n' -I{} bash -c \
    'IFS=$'"'"'\t'"'"' read -r a b c d e f <<<"$1"; bash "$0" --one "$a" "$b" "$c" "$d" "$e" "$f"' \
    "$0" {} >"$work/results.unsorted" || true
sort -V "$work/results.unsorted" >"$work/results.txt"
elapsed=$(($(date +%s) - start))

# WAIVERS
declare -A waived_reason=()
waiver_problems=0
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ $id == id || -z $id ]] && continue
    if [[ -z ${reason// /} ]]; then
      echo "PROBLEM waiver of $id has no reason"
      waiver_problems=$((waiver_problems + 1))
    fi
    waived_reason[$id]=$reason
  done <"$waivers"
  if ((${#waived_reason[@]} > 2)); then
    echo "PROBLEM ${#waived_reason[@]} waivers, at most 2 are allowed"
    waiver_problems=$((waiver_problems + 1))
  fi
fi

# REPORT
killed=0 survived=0 waived=0 problems=0
declare -A reported=()
while read -r id verdict detail; do
  reported[$id]=1
  test=${row_test[$id]:-}
  case $verdict in
    killed)
      killed=$((killed + 1))
      if [[ -n ${waived_reason[$id]:-} ]]; then
        echo "PROBLEM $id is waived but was killed by $test"
        problems=$((problems + 1))
      else
        echo "KILLED   $id $test ($detail)"
      fi
      ;;
    survived)
      if [[ -n ${waived_reason[$id]:-} ]]; then
        waived=$((waived + 1))
        echo "WAIVED   $id $test (${waived_reason[$id]})"
      else
        survived=$((survived + 1))
        echo "SURVIVED $id $test, see $work/$id/log"
      fi
      ;;
    *)
      problems=$((problems + 1))
      echo "PROBLEM  $id $verdict ${detail:-}"
      ;;
  esac
done <"$work/results.txt"
for row in "${rows[@]}"; do
  id=${row%%$'\t'*}
  if [[ -z ${reported[$id]:-} ]]; then
    echo "PROBLEM  $id gave no result"
    problems=$((problems + 1))
  fi
done
problems=$((problems + waiver_problems))
echo "mutants: ${#rows[@]} rows, $killed killed, $survived survived, $waived waived," \
  "$problems problems, $elapsed s with $jobs jobs"
((survived == 0 && problems == 0))
