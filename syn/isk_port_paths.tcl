# Combinational paths between top ports
#
# Runs inside yosys on the flattened top after proc and constant folding, with the top's name as
# its argument:
#   tcl syn/isk_port_paths.tcl isk_top_v

set top [lindex $argv 0]
set exempt {clk rst_n}
set stops {$ff $dff $dffe $dffsr $dffsre $adff $adffe $aldff $aldffe $sdff $sdffe $sdffce}

proc listed {args} {
  set names {}
  foreach line [split [yosys tee -q -s result.string select -list {*}$args] "\n"] {
    set line [string trim $line]
    if {$line ne ""} {
      lappend names [string range $line [expr {[string first / $line] + 1}] end]
    }
  }
  return $names
}

# Refuse cells that the cone cannot look into
yosys hierarchy -top $top
if {[llength [listed t:* t:\$* %d]] != 0} {
  error "port paths: $top holds module instances after flatten"
}

# Split memories into their ports and stop at clocked read ports, as at flip-flops. An
# unclocked read port passes its address to its data.
yosys memory_unpack
set clocked [listed t:\$memrd_v2 r:CLK_ENABLE=1 %i]
if {[llength $clocked] != 0} {
  yosys chtype -set \$memrd_clocked t:\$memrd_v2 r:CLK_ENABLE=1 %i
  lappend stops \$memrd_clocked
}
set reads [listed t:\$memrd_v2]
puts "port paths: $top has [llength $reads] unclocked and [llength $clocked] clocked memory read ports"

set outputs [listed o:*]
set inputs [listed i:*]
if {[llength $inputs] == 0 || [llength $outputs] == 0} {
  error "port paths: no ports found in $top"
}
puts "port paths: tracing [llength $outputs] outputs back to [llength $inputs] inputs"

# Trace each output back through logic to the inputs that reach it
set found 0
set stop [join $stops ,]
foreach output [lsort $outputs] {
  foreach input [lsort [listed o:$output %ci*:-$stop i:* %i]] {
    if {[lsearch -exact $exempt $input] < 0} {
      puts "port paths: $input reaches $output through logic only"
      incr found
    }
  }
}

if {$found != 0} {
  error "port paths: $found combinational paths from an input to an output of $top"
}
puts "port paths: no input of $top other than [join $exempt { and }] reaches an output through logic only"
