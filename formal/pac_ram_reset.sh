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
# proof summary. A run that left no status, no report or an unproved property fails.
summary() {
  local build_dir=$1 failed=0
  shift
  for variant in "$@"; do
    local dir=$build_dir/$variant
    local status=MISSING seconds=- result='not run' code=
    if [ -f "$dir/status" ]; then
      read -r code seconds < "$dir/status"
      local properties proved macros
      properties=$(grep -c $'\t' "$dir/report.txt" 2>/dev/null)
      proved=$(grep -c $'\tproved$' "$dir/report.txt" 2>/dev/null)
      macros=$(sed -n 's/^# macros: \([0-9]*\).*/\1/p' "$dir/report.txt" 2>/dev/null)
      if [ "$code" = 0 ] && [ "${properties:-0}" -gt 0 ] && [ "$proved" = "$properties" ]; then
        status=PASS
        result="$proved of $properties properties proved on $macros macros, any state"
      else
        status=FAIL
        if [ "${properties:-0}" -gt 0 ]; then
          result="$((properties - proved)) of $properties properties not proved"
        else
          result="no report ($(tail -n 1 "$dir/output.txt" 2>/dev/null))"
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
