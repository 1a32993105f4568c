#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of rtl/ and runs its test in
# the simulator. A mutant is killed when the test fails. Rows whose file is in
# MUTANT_FILES (space separated, all when empty) are run.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}

[[ -f $table ]] || { echo "mutants: missing $table" >&2; exit 2; }

# One mutant in its own copy of the repository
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
  # A line that moved is found again by its text, taking the copy nearest to
  # the recorded line number.
  current=$(sed -n "${line}p" "$copy/$file")
  trimmed=$(printf '%s' "$current" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [[ $trimmed != "$old" ]]; then
    nearest=$(awk -v old="$old" -v line="$line" '
      { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
      text == old { distance = NR > line ? NR - line : line - NR
                    if (best == "" || distance < best) { best = distance; found = NR } }
      END { print found }' "$copy/$file")
    if [[ -z $nearest ]]; then
      echo "$id gone"
      exit 0
    fi
    line=$nearest
    current=$(sed -n "${line}p" "$copy/$file")
  fi
  indent=${current%%[![:space:]]*}
  python3 - "$copy/$file" "$line" "$indent$new" <<'PY'
import sys
path, number, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = text
open(path, "w").write("\n".join(lines))
PY
  grep -E "^$test[[:space:]]" "$root/dv/tests/tests.txt" >"$copy/test.txt" ||
    { echo "$id no-test"; exit 0; }
  : >"$copy/known.txt"
  # Only a test that built and then failed is a kill.
  (cd "$copy" && make --no-print-directory test SIM_ONLY=1 TEST_LIST=test.txt \
    KNOWN_FAILING=known.txt TEST_BUILD_DIR=build-tests TEST_JOBS=1) >"$copy/log" 2>&1 || true
  test_log=$copy/build-tests/sim/$test/log
  if [[ ! -f $test_log ]]; then
    echo "$id not-run"
  elif grep -qE '^[^ ]+:[0-9]+:([0-9]+:)? error:' "$test_log"; then
    echo "$id build-error"
  elif grep -qE "^FAIL +sim +$test " "$copy/log"; then
    echo "$id killed"
  elif grep -qE "^PASS +sim +$test " "$copy/log"; then
    echo "$id survived"
  else
    echo "$id not-run"
  fi
  exit 0
fi

# ROWS
rows=()
while IFS=$'\t' read -r id file line kind old new test; do
  [[ $id == id ]] && continue
  if [[ -n ${MUTANT_FILES:-} ]] && [[ " $MUTANT_FILES " != *" $file "* ]]; then
    continue
  fi
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done <"$table"
((${#rows[@]} > 0)) || { echo "mutants: no rows selected" >&2; exit 2; }

mkdir -p "$work"
printf '%s\n' "${rows[@]}" |
  xargs -P "$jobs" -d '\n' -I{} bash -c \
    'IFS=$'"'"'\t'"'"' read -r a b c d e f <<<"$1"; bash "$0" --one "$a" "$b" "$c" "$d" "$e" "$f"' \
    "$0" {} | sort >"$work/results.txt"

# REPORT
killed=0 survived=0 waived=0 problems=0
while read -r id verdict; do
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [[ -f $waivers ]] && grep -q "^$id"$'\t' "$waivers"; then
        waived=$((waived + 1))
        echo "WAIVED $id"
      else
        survived=$((survived + 1))
        echo "SURVIVED $id, see $work/$id/log"
      fi
      ;;
    *) problems=$((problems + 1)); echo "PROBLEM $id $verdict" ;;
  esac
done <"$work/results.txt"
echo "mutants: $killed killed, $survived survived, $waived waived, $problems not run"
((survived == 0 && problems == 0 && waived <= 2))
