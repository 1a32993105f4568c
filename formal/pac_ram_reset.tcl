# SETTINGS
set variant $::env(RAM_RESET_VARIANT)
set file_list $::env(RAM_RESET_FILES)
set macro_list $::env(RAM_RESET_MACROS)
set parameters $::env(RAM_RESET_PARAMETERS)
set units $::env(RAM_RESET_UNITS)
set report $::env(RAM_RESET_REPORT)
set timeout $::env(RAM_RESET_TIMEOUT)
set top pac_top
set reset_port rst_n
set pins {ce_in we_in addr_in wd_in}
set clock_pin clk

proc fail {message} {
  global variant
  puts stderr "ram reset check: $variant: $message"
  exit 1
}

proc objects {selection} {
  set names {}
  foreach line [split [yosys tee -q -s result.string select -list {*}$selection] \n] {
    set line [string trim $line]
    if {$line ne ""} {
      lappend names [string range $line [expr {[string first / $line] + 1}] end]
    }
  }
  return $names
}

# Register bits as name[7:4,1]
proc bit_names {bits_by_word} {
  set names {}
  foreach word [lsort [dict keys $bits_by_word]] {
    set bits [lsort -integer -unique [lsearch -all -inline -not [dict get $bits_by_word $word] {}]]
    if {[llength $bits] == 0} {
      lappend names $word
      continue
    }
    set spans {}
    set first [lindex $bits 0]
    set last $first
    foreach bit [concat [lrange $bits 1 end] {{}}] {
      if {$bit ne "" && $bit == $last + 1} {
        set last $bit
        continue
      }
      lappend spans [expr {$first == $last ? $first : "$last:$first"}]
      set first $bit
      set last $bit
    }
    lappend names "$word\[[join [lreverse $spans] ,]\]"
  }
  return [join $names { }]
}

# MACRO MODULES
set macro_files {}
set macro_modules {}
set handle [open $macro_list]
foreach line [split [read $handle] \n] {
  set path [string trim [regsub {//.*} $line {}]]
  if {$path eq ""} {
    continue
  }
  lappend macro_files $path
  set source [open $path]
  foreach {match name} [regexp -all -inline {(?:^|\n)\s*module\s+(\w+)} [read $source]] {
    lappend macro_modules $name
  }
  close $source
}
close $handle
if {[llength $macro_modules] == 0} {
  fail "no macro module in $macro_list"
}

# ELABORATION
set options [list --ignore-assertions --top $top]
foreach parameter $parameters {
  lappend options -G $parameter
}
foreach module $macro_modules {
  lappend options --blackboxed-module $module
}
yosys read_slang {*}$options -f $file_list {*}$macro_files
yosys hierarchy -top $top
yosys flatten
yosys cd $top
set primary_inputs [objects i:*]

# MACRO PINS
# Each macro is renamed ram_N, and each of its input pins but the clock
# becomes an output ram_N_PIN of the top, which keeps no other output.
set macro_types {}
foreach module $macro_modules {
  lappend macro_types t:$module
}
set macros {}
set unit_counts {}
foreach unit $units {
  set selection [concat $unit.* $macro_types [lrepeat [expr {[llength $macro_types] - 1}] %u] %i]
  set found [lsort [objects $selection]]
  if {[llength $found] == 0} {
    fail "no macro under $unit"
  }
  lappend unit_counts "[llength $found] under $unit"
  set macros [concat $macros $found]
}
yosys delete -port o:*
set index 0
foreach macro $macros {
  yosys rename $macro ram_$index
  incr index
}
yosys expose -evert -sep _ ram_*
yosys delete -port o:ram_*_$clock_pin
for {set index 0} {$index < [llength $macros]} {incr index} {
  foreach pin $pins {
    if {[llength [objects o:ram_${index}_$pin]] != 1} {
      fail "macro [lindex $macros $index] has no pin $pin"
    }
  }
}
if {[llength [objects o:*]] != [llength $pins] * [llength $macros]} {
  fail "a macro has an input pin other than $pins and $clock_pin"
}

# INPUT CONE
# The cone of the pins stops at register outputs. A latch or memory inside it
# is state this check does not model, so it fails.
set stop {}
foreach {type ports} {
  $dff {D,CLK} $dffe {D,CLK,EN} $adff {D,CLK,ARST} $adffe {D,CLK,EN,ARST}
  $aldff {D,CLK,AD,ALOAD} $aldffe {D,CLK,EN,AD,ALOAD}
} {
  append stop ":-$type\[$ports\]"
}
yosys select -set cone o:* %ci*$stop
yosys delete @cone %n t:* %i
yosys opt_clean
foreach type {$sdff* $dffsr* $dlatch* $adlatch* $sr $mem* $fsm $_SDFF* $_DFFSR* $_DLATCH* $_SR_*} {
  if {[llength [objects t:$type]] != 0} {
    fail "unsupported state element ($type) in the cone of the RAM pins"
  }
}

# FORCED RESET
# Every bit of an asynchronously reset register gets its own force input,
# because the reset reaches each flop at its own time. async2sync then turns
# the bit into force ? reset value : state.
yosys simplemap t:\$adff t:\$adffe t:\$aldff t:\$aldffe
yosys opt_clean
set async_load [list t:\$_ALDFF_* t:\$_ALDFFE_* %u %x:+\[AD\] t:\$_ALDFF_* t:\$_ALDFFE_* %u %d]
if {[llength [objects $async_load]] != 0} {
  fail "a register with an asynchronous load from a signal reaches a RAM pin"
}
foreach {old new} {
  $_ALDFF_?N_ $_ALDFF_PP_ $_ALDFF_?P_ $_ALDFF_PP_
  $_ALDFFE_?N?_ $_ALDFFE_PPP_ $_ALDFFE_?P?_ $_ALDFFE_PPP_
  $_DFF_??0_ $_DFF_PP0_ $_DFF_??1_ $_DFF_PP1_
  $_DFFE_??0?_ $_DFFE_PP0P_ $_DFFE_??1?_ $_DFFE_PP1P_
} {
  yosys chtype -set $new t:$old
}
set forced {}
foreach {type pin} {$_ALDFF_PP_ L $_ALDFFE_PPP_ L $_DFF_PP0_ R $_DFF_PP1_ R $_DFFE_PP0P_ R $_DFFE_PP1P_ R} {
  foreach cell [objects t:$type] {
    lappend forced $cell $pin
  }
}
set force_width [expr {[llength $forced] / 2}]
if {$force_width == 0} {
  fail "no asynchronously reset register reaches a RAM pin"
}
yosys add -input force $force_width
set bit 0
foreach {cell pin} $forced {
  yosys connect -port $cell $pin force\[$bit\]
  incr bit
}

# async2sync names the register bit behind each force input
set replaced [yosys tee -s result.string async2sync]
set registers {}
set reset_bits {}
foreach {match bit name index} [regexp -all -inline \
    {(?:ALOAD|ARST)=\\force \[(\d+)\][^\n]*Q=\\(\S+)(?: \[(\d+)\])?} $replaced] {
  dict set registers $bit [list $name $index]
  dict lappend reset_bits $name $index
}
if {[dict size $registers] != $force_width} {
  fail "async2sync named [dict size $registers] of $force_width forced register bits"
}

# FREE STATE
# Every register output becomes an input shared by both copies, so the proof
# covers every state, reachable or not.
yosys delete t:\$dff t:\$dffe t:\$_DFF_* t:\$_DFFE_*
yosys opt_clean
yosys setundef -undriven -expose
yosys opt_clean
foreach type {$*dff* $*DFF* $*latch* $*LATCH* $mem*} {
  if {[llength [objects t:$type]] != 0} {
    fail "state element ($type) left in the cone of the RAM pins"
  }
}
set cone_inputs [objects {o:* %ci* i:* %i}]
set primary_in_cone [lsort [lmap name $primary_inputs {
  expr {$name in $cone_inputs ? $name : [continue]}
}]]
if {$reset_port in $primary_in_cone} {
  fail "$reset_port reaches a RAM pin through logic alone, which this check does not model"
}

# GOLD AND GATE
# The gold copy ties its forces off inside and keeps an unused force port, so
# the miter gives both copies the same inputs.
yosys cd
yosys copy $top gold
yosys copy $top gate
yosys cd gold
yosys rename force force_off
yosys delete -port w:force_off
yosys connect -set force_off ${force_width}'b[string repeat 0 $force_width]
yosys add -input force $force_width
yosys cd
yosys miter -equiv -make_outputs -flatten gold gate miter
yosys hierarchy -top miter

# PROPERTIES
# A property holds when the -prove terms follow from the -set terms. Its
# premise must also be satisfiable, or the property is reported vacuous.
proc prove {sets proves shows} {
  global timeout
  set output [yosys tee -s result.string sat -timeout $timeout {*}$sets {*}$proves \
    -show [join $shows ,] miter]
  if {[string match "*SAT proof finished - no model found: SUCCESS!*" $output]} {
    return [list proved ""]
  }
  if {[string match "*SAT proof finished - model found: FAIL!*" $output]} {
    return [list FAILED $output]
  }
  return [list undecided $output]
}

proc satisfiable {sets} {
  global timeout
  set output [yosys tee -s result.string sat -timeout $timeout {*}$sets miter]
  if {[string match "*SAT solving finished - model found:*" $output]} {
    return yes
  }
  if {[string match "*SAT solving finished - no model found.*" $output]} {
    return no
  }
  return undecided
}

proc counterexample {output} {
  global registers force_width
  set lines {}
  set forced_bits {}
  foreach line [split $output \n] {
    if {[regexp {^\s+\\in_force\s.*\s([01]+)$} $line -> bits]} {
      for {set bit 0} {$bit < $force_width} {incr bit} {
        if {[string index $bits end-$bit] eq "1"} {
          dict lappend forced_bits {*}[dict get $registers $bit]
        }
      }
    } elseif {[regexp {^\s+(\\|Signal|---)} $line]} {
      lappend lines $line
    }
  }
  return "forced: [bit_names $forced_bits]\n[join $lines \n]"
}

set all_forced ${force_width}'b[string repeat 1 $force_width]
set words [lsort [dict keys $reset_bits]]
set rows {}
set failures 0
set counterexamples [open [file rootname $report].cex w]
for {set index 0} {$index < [llength $macros]} {incr index} {
  lassign [lmap pin $pins {set pin gold_ram_${index}_$pin}] gold_ce gold_we gold_addr gold_wd
  lassign [lmap pin $pins {set pin gate_ram_${index}_$pin}] gate_ce gate_we gate_addr gate_wd
  set shows [list in_force $gold_ce $gate_ce $gold_we $gate_we $gold_addr $gate_addr]
  foreach word $words {
    lappend shows gold.$word gate.$word
  }
  set same [list -prove $gate_we $gold_we -prove $gate_addr $gold_addr -prove $gate_wd $gold_wd]

  # Each entry: property, premise, then pairs of -set and -prove terms.
  #   P0  with every bit forced, an enabled access is dropped whole or kept whole
  #   P1  no write pin rises
  #   P2  no enable rises beside a high gold write pin
  #   P3  a gold write keeps its address and data
  #   P4  no write pin changes, for any forced bits
  # P0 is split on the forced pins: enable high, or write high with enable
  # low, must keep the gold write pin, address and data.
  set checks [list \
    P0 [list -set in_force $all_forced -set $gold_ce 1] [list \
      [list -set in_force $all_forced -set $gold_ce 1 -set $gate_ce 1] $same \
      [list -set in_force $all_forced -set $gold_ce 1 -set $gate_ce 0 -set $gate_we 1] $same] \
    P1 [list -set $gate_we 1] [list \
      [list -set $gate_we 1] [list -prove $gold_we 1]] \
    P2 [list -set $gold_we 1 -set $gate_ce 1] [list \
      [list -set $gold_we 1 -set $gate_ce 1] [list -prove $gold_ce 1]] \
    P3 [list -set $gold_we 1 -set $gold_ce 1] [list \
      [list -set $gold_we 1 -set $gold_ce 1] \
      [list -prove $gate_addr $gold_addr -prove $gate_wd $gold_wd]] \
    P4 [list -set $gold_we 1] [list \
      {} [list -prove $gate_we $gold_we]]]

  foreach {property premise cases} $checks {
    set result proved
    foreach {sets proves} $cases {
      lassign [prove $sets $proves $shows] status output
      if {$status ne "proved"} {
        set result $status
        puts $counterexamples "=== $variant [lindex $macros $index] $property $result"
        puts $counterexamples [counterexample $output]
        break
      }
    }
    if {$result eq "proved"} {
      switch [satisfiable $premise] {
        no { set result vacuous }
        undecided { set result undecided }
      }
    }
    if {$result ne "proved"} {
      incr failures
    }
    lappend rows [list [lindex $macros $index] $property $result]
  }
}
close $counterexamples

# REPORT
set handle [open $report w]
puts $handle "# variant: $variant"
puts $handle "# macros: [llength $macros] ([join $unit_counts {, }])"
puts $handle "# reset register bits: $force_width ([bit_names $reset_bits])"
puts $handle "# primary inputs in the cone: [expr {[llength $primary_in_cone] ? [join $primary_in_cone { }] : {none}}]"
puts $handle "# properties: [llength $rows], not proved: $failures"
foreach row $rows {
  puts $handle [join $row "\t"]
}
close $handle
if {$failures != 0} {
  fail "$failures of [llength $rows] properties not proved, counterexamples in [file rootname $report].cex"
}
