# HOLD BUFFER LIMIT
# The 50 ps clock uncertainty also applies to hold, so every register that
# loads another with no logic between them needs about that much delay added at
# BC. So does every register loaded straight from an input port, whose minimum
# delay is only half the uncertainty. Units made mostly of such register slices
# need more hold buffers than the stock limit of a fifth of the instances, and
# the ingress, which captures whole keys from its ports, ran out of buffers at
# 60 %. Every repair_timing call of the flow therefore gets the highest limit
# it takes.
set ::pac_max_buffer_percent 100

if {[info procs pac_stock_repair_timing] eq ""} {
  rename repair_timing pac_stock_repair_timing
  proc repair_timing {args} {
    if {"-max_buffer_percent" ni $args} {
      lappend args -max_buffer_percent $::pac_max_buffer_percent
    }
    uplevel 1 [list pac_stock_repair_timing {*}$args]
  }
}
