# Gate enable rules

# Take the top module and the gate's formal view from the arguments
set top [lindex $argv 0]
set view [lindex $argv 1]
set work [pwd]

# Fold each flip-flop's hold into its enable and give each memory write port a cell
yosys opt_dff -nosdff
yosys memory_unpack
yosys opt_clean
yosys write_rtlil $work/gate_enables_in.il

set file [open $work/gate_enables_in.il r]
set lines [split [read $file] "\n"]
close $file

# Collect the gates, flip-flops and memories of the top module
set gates {}
set flops {}
set mems {}
set unhandled {}
set in_top 0
set cell ""
foreach line $lines {
  set text [string trim $line]
  if {[regexp {^module (\S+)$} $text -> name]} {
    set in_top [expr {$name eq "\\$top"}]
    continue
  }
  if {!$in_top} continue
  if {[regexp {^cell (\S+) (\S+)$} $text -> type name]} {
    set cell $name
    set cell_type($cell) $type
    set cell_params($cell) {}
    set cell_ports($cell) {}
    continue
  }
  if {$cell eq ""} continue
  if {$text eq "end"} {
    set type $cell_type($cell)
    if {$type eq "\\tk_clock_gate"} {
      lappend gates $cell
    } elseif {[regexp {^\$(dff|dffe|adff|adffe|aldff|aldffe|dffsr|dffsre)$} $type]} {
      lappend flops $cell
    } elseif {$type eq "\$memwr_v2"} {
      lappend mems $cell
    } elseif {[regexp {^\$(sdff|sdffe|sdffce|ff|mem|mem_v2|memwr|dlatch|adlatch|dlatchsr)$} $type]} {
      lappend unhandled "$type $cell"
    }
    set cell ""
    continue
  }
  if {[regexp {^parameter (\S+) (.*)$} $text -> key value]} {
    dict set cell_params($cell) $key $value
  } elseif {[regexp {^connect (\S+) (.*)$} $text -> key value]} {
    dict set cell_ports($cell) $key $value
  }
}

# Stop on storage whose enable the rules cannot read
if {[llength $unhandled] > 0} {
  error "gate enables: cells of unknown enable: [join $unhandled {, }]"
}
if {[llength $gates] == 0} {
  error "gate enables: no tk_clock_gate in $top"
}

# Map each gated clock to its gate and each gate to the one above it
foreach gate $gates {
  set gated([dict get $cell_ports($gate) \\clk_gated]) $gate
}
foreach gate $gates {
  set source [dict get $cell_ports($gate) \\clk]
  set above($gate) [expr {[info exists gated($source)] ? $gated($source) : ""}]
}

proc param_value {text} {
  if {[regexp {^\d+'([01]+)$} $text -> bits]} {
    return [expr {"0b$bits"}]
  }
  return $text
}

proc plain {text} {
  return [string map {"\\" "" "\"" ""} $text]
}

# Assert the enable of every gate above a clock under a storage enable
set extra {}
set count 0
set checked 0
set open_flops {}

proc add_rules {clock enable label} {
  global extra count gated above cell_ports
  for {set gate $gated($clock)} {$gate ne ""} {set gate $above($gate)} {
    incr count
    set name [string map {" " "" "{" "" "}" ""} "[plain $label]@[plain $gate]"]
    lappend extra "  attribute \\src \"gate enable rule: [plain $label] on [plain $gate]\""
    lappend extra "  cell \$assert \\gate_rule_$count:$name"
    lappend extra "    connect \\A [dict get $cell_ports($gate) \\enable]"
    lappend extra "    connect \\EN $enable"
    lappend extra "  end"
  }
}

# Add a one-bit logic cell and return its output wire
proc logic_cell {type inputs} {
  global extra logic_count
  incr logic_count
  set output "\\gate_rule_logic_$logic_count"
  lappend extra "  wire $output"
  lappend extra "  cell \$$type \\gate_rule_cell_$logic_count"
  lappend extra "    parameter \\A_SIGNED 0"
  lappend extra "    parameter \\A_WIDTH 1"
  if {[llength $inputs] == 2} {
    lappend extra "    parameter \\B_SIGNED 0"
    lappend extra "    parameter \\B_WIDTH 1"
    lappend extra "    connect \\B [lindex $inputs 1]"
  }
  lappend extra "    parameter \\Y_WIDTH 1"
  lappend extra "    connect \\A [lindex $inputs 0]"
  lappend extra "    connect \\Y $output"
  lappend extra "  end"
  return $output
}
set logic_count 0

# Flip-flops. An enable counts only outside the flip-flop's own asynchronous
# reset or load, which needs no clock edge.
foreach flop $flops {
  set clock [dict get $cell_ports($flop) \\CLK]
  if {![info exists gated($clock)]} continue
  incr checked
  set ports $cell_ports($flop)
  set params $cell_params($flop)
  set enable "1'1"
  if {[dict exists $ports \\EN]} {
    set enable [dict get $ports \\EN]
    if {[param_value [dict get $params \\EN_POLARITY]] == 0} {
      set enable [logic_cell not [list $enable]]
    }
  } else {
    lappend open_flops "[plain [dict get $ports \\Q]] on [plain $gated($clock)]"
  }
  foreach {port polarity} {\\ARST \\ARST_POLARITY \\ALOAD \\ALOAD_POLARITY} {
    if {![dict exists $ports $port]} continue
    set quiet [dict get $ports $port]
    if {[param_value [dict get $params $polarity]] == 1} {
      set quiet [logic_cell not [list $quiet]]
    }
    set enable [logic_cell and [list $enable $quiet]]
  }
  if {[dict exists $ports \\SET] || [dict exists $ports \\CLR]} {
    error "gate enables: [plain $flop] has per-bit set and reset"
  }
  add_rules $clock $enable [dict get $ports \\Q]
}

# Memory write ports, enabled by any bit of the port's enable
foreach mem $mems {
  if {[param_value [dict get $cell_params($mem) \\CLK_ENABLE]] != 1} {
    error "gate enables: memory write [plain $mem] has no clock"
  }
  set clock [dict get $cell_ports($mem) \\CLK]
  if {![info exists gated($clock)]} continue
  incr checked
  set width [param_value [dict get $cell_params($mem) \\WIDTH]]
  set any "\\gate_rule_wen_$checked"
  lappend extra "  wire $any"
  lappend extra "  cell \$reduce_or \\gate_rule_or_$checked"
  lappend extra "    parameter \\A_SIGNED 0"
  lappend extra "    parameter \\A_WIDTH $width"
  lappend extra "    parameter \\Y_WIDTH 1"
  lappend extra "    connect \\A [dict get $cell_ports($mem) \\EN]"
  lappend extra "    connect \\Y $any"
  lappend extra "  end"
  add_rules $clock $any "[dict get $cell_params($mem) \\MEMID]:[param_value [dict get $cell_params($mem) \\PORTID]]"
}

# Report the gate tree and every gated flip-flop without an enable
puts "gate enables: [llength $gates] gates, $checked gated flip-flops and memories, $count rules"
foreach gate [lsort $gates] {
  set level [plain [dict get $cell_ports($gate) \\clk]]
  if {$above($gate) ne ""} {
    set level [plain $above($gate)]
  }
  puts "gate enables: [plain $gate] under $level"
}
foreach flop $open_flops {
  puts "gate enables: no enable on $flop"
}
if {$checked == 0} {
  error "gate enables: no flip-flop on a gated clock in $top"
}

# Insert the rules at the end of the top module and read the design back
set out [open $work/gate_enables_out.il w]
set in_top 0
foreach line $lines {
  set text [string trim $line]
  if {[regexp {^module (\S+)$} $text -> name]} {
    set in_top [expr {$name eq "\\$top"}]
  }
  if {$in_top && $line eq "end"} {
    puts $out [join $extra "\n"]
    set in_top 0
  }
  puts $out $line
}
close $out

# Replace the gates by their formal view
yosys design -reset
yosys read_rtlil $work/gate_enables_out.il
yosys read_verilog -sv -overwrite $view
yosys hierarchy -top $top
yosys proc
yosys flatten
yosys memory_collect

# Map the memories to flip-flops, for the witness traces of the AIGER engines
yosys memory_map
yosys opt_clean
yosys select -assert-none t:tk_clock_gate
