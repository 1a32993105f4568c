#!/usr/bin/env bash
set -u

build_dir=$1
shift

failed=0
printf '%-16s %-10s %-6s %-6s %-8s %6s  %s\n' unit task mode depth status seconds result

for sby_file in "$@"; do
  unit=$(basename "$sby_file" .sby)
  tasks=$("${SBY:-sby}" --dumptasks "$sby_file") || { echo "$unit: cannot list tasks"; failed=1; continue; }
  for task in $tasks; do
    work="$build_dir/${unit}_$task"
    config="$work/config.sby"
    mode=$(awk '$1 == "mode" { print $2 }' "$config" 2>/dev/null)
    depth=$(awk '$1 == "depth" { print $2 }' "$config" 2>/dev/null)
    engine=$(awk '/^\[engines\]/ { getline; print $1 " " $2; exit }' "$config" 2>/dev/null)
    status=$(awk '{ print $1 }' "$work/status" 2>/dev/null)
    seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$work/logfile.txt" 2>/dev/null | tail -n 1)
    case "$mode" in
      prove) result="unbounded, $engine" ;;
      bmc) result="bounded to $depth cycles, $engine" ;;
      cover) result="every cover reached within $depth cycles, $engine" ;;
      *) result='' ;;
    esac
    if [ "${status:-}" != PASS ]; then
      failed=1
      result='not proved'
    fi
    printf '%-16s %-10s %-6s %-6s %-8s %6s  %s\n' "$unit" "$task" "${mode:--}" "${depth:--}" \
      "${status:-MISSING}" "${seconds:--}" "$result"
  done
done

if [ -f "$build_dir/start" ]; then
  echo "wall time $(( $(date +%s) - $(cat "$build_dir/start") )) s"
fi

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: all tasks passed"
