# Worst setup slack per unit from a one-line-per-endpoint timing report of
# synthesis. A unit is the first instance name of the endpoint, and ports
# count as "ports". Prints unit, slack, endpoint and start point.
/^Endpoint / {
  endpoint = $2
  sub(/,$/, "", endpoint)
  slack = $4
  sub(/,$/, "", slack)
  start = $6
  unit = endpoint
  sub(/[.\/].*/, "", unit)
  if (unit !~ /^u_/) unit = "ports"
  if (!(unit in worst) || slack + 0 < worst[unit] + 0) {
    worst[unit] = slack
    worst_end[unit] = endpoint
    worst_start[unit] = start
  }
  parsed++
}
END {
  if (parsed == 0) {
    print "worst_paths: no endpoint lines in the report" > "/dev/stderr"
    exit 1
  }
  for (unit in worst)
    printf "%-16s %10.1f  %s  from %s\n", unit, worst[unit], worst_end[unit], worst_start[unit]
}
