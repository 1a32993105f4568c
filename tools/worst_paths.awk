# Worst setup slack per unit among the paths of report_estimate, on the basis
# of FLOW-040. A unit is the first instance name of the endpoint, or of the
# start point for a path that ends at a port, and "ports" where neither is an
# instance. Prints unit, slack, endpoint and start point.
/^Path from / {
  line = $0
  start = line
  sub(/^Path from /, "", start)
  sub(/ to .*/, "", start)
  endpoint = line
  sub(/^Path from [^ ]+ to /, "", endpoint)
  sub(/: starts at .*/, "", endpoint)
  if (!match(line, /slack -?[0-9.]+$/)) {
    print "worst_paths: no slack in: " line > "/dev/stderr"
    failed = 1
    next
  }
  slack = substr(line, RSTART + 6)
  unit = endpoint
  if (unit !~ /^u_/) unit = start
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
  if (failed || parsed == 0) {
    print "worst_paths: no path with a slack in the estimate" > "/dev/stderr"
    exit 1
  }
  for (unit in worst)
    printf "%-16s %10.1f  %s  from %s\n", unit, worst[unit], worst_end[unit], worst_start[unit]
}
