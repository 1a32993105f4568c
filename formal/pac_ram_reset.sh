#!/usr/bin/env bash
set -u

# RUN
# Arguments: run VARIANT FILE_LIST DIR. The rest of the settings come from the
# environment that formal.mk exports.
run() {
  local variant=$1 file_list=$2 dir=$3
  rm -rf "$dir" && mkdir -p "$dir"
  local start status
  start=$(date +%s)
  RAM_RESET_VARIANT=$variant RAM_RESET_FILES=$file_list RAM_RESET_REPORT=$dir/report.txt \
    timeout "${RAM_RESET_LIMIT:-1200}" yosys -q -l "$dir/yosys.log" -c formal/pac_ram_reset.tcl \
    > "$dir/output.txt" 2>&1
  status=$?
  echo "$status $(($(date +%s) - start))" > "$dir/status"
  cat "$dir/output.txt"
  return "$status"
}

# SUMMARY
# Arguments: summary DIR VARIANT... One line a variant, in the columns of the
# proof summary. A run passes only with a zero status and a report that gives
# each of its macros one proved row for every property below. A missing or
# unparsed row fails the run.
PROPERTIES="P0 P1 P2 P3 P4"

# Prints: expected rows, rows, proved rows, unparsed lines, macros named in rows
count_rows() {
  local report=$1 macros=$2
  awk -F '\t' -v properties="$PROPERTIES" -v macros="$macros" '
    BEGIN {
      count = split(properties, names, " ")
      for (i = 1; i <= count; i++) wanted[names[i]] = 1
    }
    /^#/ { next }
    NF == 3 && ($2 in wanted) && !(($1, $2) in seen) \
        && $3 ~ /^(proved|FAILED|vacuous|undecided)$/ {
      seen[$1, $2] = 1
      rows++
      if ($3 == "proved") proved++
      if (!($1 in named)) { named[$1] = 1; found++ }
      next
    }
    { unparsed++ }
    END { print macros * count, rows + 0, proved + 0, unparsed + 0, found + 0 }
  ' "$report"
}

summary() {
  local build_dir=$1 failed=0
  shift
  for variant in "$@"; do
    local dir=$build_dir/$variant
    local status=MISSING seconds=- result='not run' code=
    if [ -f "$dir/status" ]; then
      read -r code seconds < "$dir/status"
      local macros expected rows proved unparsed found
      macros=$(sed -n 's/^# macros: \([0-9][0-9]*\) .*/\1/p' "$dir/report.txt" 2>/dev/null)
      status=FAIL
      if [ -z "$macros" ]; then
        result="no report ($(tail -n 1 "$dir/output.txt" 2>/dev/null))"
      else
        read -r expected rows proved unparsed found < <(count_rows "$dir/report.txt" "$macros")
        if [ "$code" = 0 ] && [ "$macros" -gt 0 ] && [ "$found" = "$macros" ] \
            && [ "$unparsed" = 0 ] && [ "$rows" = "$expected" ] && [ "$proved" = "$expected" ]; then
          status=PASS
          result="$proved of $expected properties proved on $macros macros, any state"
        else
          result="$expected properties expected"
          [ "$proved" = "$rows" ] || result+=", $((rows - proved)) not proved"
          [ "$rows" -ge "$expected" ] || result+=", $((expected - rows)) missing"
          [ "$unparsed" = 0 ] || result+=", $unparsed report lines unparsed"
          [ "$found" = "$macros" ] || result+=", rows name $found of $macros macros"
          [ "$code" = 0 ] || result+=", exit status $code"
        fi
      fi
    fi
    [ "$status" = PASS ] || failed=1
    printf '%-16s %-10s %-6s %-6s %-8s %6s  %s\n' pac_ram_reset "$variant" sat - "$status" \
      "$seconds" "$result"
  done
  return "$failed"
}

case ${1:-} in
  run) shift && run "$@" ;;
  summary) shift && summary "$@" ;;
  *) echo "pac_ram_reset.sh: run VARIANT FILE_LIST DIR, or summary DIR VARIANT..." >&2 && exit 2 ;;
esac
