# clocks, in picoseconds
set periods [dict create link 2000 host 1876 aon 20000]

# A clock port belongs to a domain by its name. A unit laid out alone has only some of the top's clock
# ports, or a plain clk_i whose domain comes from ONX_CLOCK_DOMAIN (the data link layer units run on the
# link clock).
set domain_ports [dict create link {link_clk_i link_gclk_i} host {aclk_i} aon {aon_clk_i}]
if {[info exists ::env(ONX_CLOCK_DOMAIN)] && $::env(ONX_CLOCK_DOMAIN) ne ""} {
  dict lappend domain_ports $::env(ONX_CLOCK_DOMAIN) clk_i
}

set clocks [dict create]
set domain_clock [dict create]
set clock_ports {}
dict for {domain ports} $domain_ports {
  foreach port $ports {
    if {[llength [get_ports -quiet $port]] == 0} {
      continue
    }
    set name [expr {$port eq "aclk_i" ? "aclk" : [string range $port 0 end-2]}]
    create_clock -name $name -period [dict get $periods $domain] [get_ports $port]
    dict set clocks $name $domain
    if {![dict exists $domain_clock $domain]} {
      dict set domain_clock $domain $name
    }
    lappend clock_ports $port
  }
}
if {[dict size $clocks] == 0} {
  error "no clock port of a known domain, set ONX_CLOCK_DOMAIN for a plain clk_i"
}
set top_level [expr {[llength [get_ports -quiet s_axi_awvalid_i]] > 0}]

# ideal clocks before placement, with margin for jitter and skew
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]
set_clock_transition 30 [all_clocks]

# ports of each domain
set inputs [dict create]
set outputs [dict create]
if {$top_level} {
  dict set inputs host [get_ports {aresetn_i test_mode_i s_axi_*_i m_axi_*_i msi_*_i apb_*_i}]
  dict set outputs host [get_ports {s_axi_*_o m_axi_*_o msi_*_o apb_*_o irq_*_o}]
  dict set inputs link [get_ports {link_rst_ni phy_*_i}]
  dict set outputs link [get_ports {phy_*_o}]
  dict set inputs aon [get_ports {aon_rst_ni clkreq_n_i wake_n_i}]
  dict set outputs aon [get_ports {clkreq_n_oe_o perst_n_o wake_o}]
} else {
  set unit_inputs {}
  foreach port [all_inputs] {
    if {[lsearch -exact $clock_ports [get_full_name $port]] < 0} {
      lappend unit_inputs $port
    }
  }
  # A unit with several domains has no list of which port belongs to which, so every port is constrained
  # against the clock of every domain. The paths that cross domains are then cut or bounded below, as
  # inside the block.
  foreach domain [lsort -unique [dict values $clocks]] {
    dict set inputs $domain $unit_inputs
    dict set outputs $domain [all_outputs]
  }
}

# The SoC side takes at most 30% of a cycle before an input arrives and after an output leaves, and at
# least 5% for hold.
dict for {domain clock} $domain_clock {
  set period [dict get $periods $domain]
  foreach {direction ports} [list in [expr {[dict exists $inputs $domain] ? [dict get $inputs $domain] : {}}] \
                               out [expr {[dict exists $outputs $domain] ? [dict get $outputs $domain] : {}}]] {
    if {[llength $ports] == 0} {
      continue
    }
    if {$direction eq "in"} {
      set_input_delay -clock $clock -max [expr {0.30 * $period}] -add_delay $ports
      set_input_delay -clock $clock -min [expr {0.05 * $period}] -add_delay $ports
      set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
    } else {
      set_output_delay -clock $clock -max [expr {0.30 * $period}] -add_delay $ports
      set_output_delay -clock $clock -min [expr {0.05 * $period}] -add_delay $ports
      set_load 4 $ports
    }
  }
}

# test_mode_i is tied low in operation
if {[llength [get_ports -quiet test_mode_i]] > 0} {
  set_case_analysis 0 [get_ports test_mode_i]
}

# Resets are asserted asynchronously and released through the reset synchronizers. A unit's reset-seen
# inputs come from another domain's reset synchronizer in the same way.
set resets [get_ports -quiet {aresetn_i *rst_ni *rst_n_i *_rst_seen_*_ni}]
if {[llength $resets] > 0} {
  set_false_path -comment "asynchronous reset" -from $resets
}

# A crossing wrapper bounds the path into the first flop of an onx_sync (a single bit, or a gray-coded
# FIFO pointer that must not skew by more than one step), the destination word of an onx_cfg_sync or
# onx_word_sync and the read register of a two-clock RAM built from flops (all written well before the
# synchronized handshake or pointer that lets them be read). The wrappers are counted in the hierarchy that synthesis
# elaborated, and each one must still have the registers its bound ends on, so that renaming such a
# register stops the run instead of leaving the crossing unbounded. A wrapper that synthesis removed
# whole has nothing to bound. A two-clock RAM built from macros keeps its crossing inside the macros, and
# the one inside onx_ram_1r1w has a single clock, so neither is counted.
set crossing_registers [dict create \
  onx_sync {stage_q} \
  onx_cfg_sync {dst_data_q dst_data_o} \
  onx_word_sync {dst_data_q dst_data_o} \
  onx_ram_2c {rdata_q rdata_o}]

if {[info exists ::env(RESULTS_DIR)]} {
  set synth_results $::env(RESULTS_DIR)
} elseif {[info exists ::env(ONX_SYNTH)]} {
  set synth_results $::env(ONX_SYNTH)/results/asap7/[current_design]/base
} else {
  error "no synthesis results folder (RESULTS_DIR or ONX_SYNTH) to count the crossing wrappers in"
}
set hierarchy $synth_results/1_1_yosys_canonicalize.rtlil
if {![file readable $hierarchy]} {
  error "no elaborated hierarchy $hierarchy to count the crossing wrappers in"
}

# cells of each elaborated module, as pairs of type and instance name
set modules [dict create]
set handle [open $hierarchy]
while {[gets $handle line] >= 0} {
  if {[string match {module \\*} $line]} {
    set module [string range [lindex [split $line] 1] 1 end]
    dict set modules $module {}
  } elseif {[string match {  cell \\*} $line]} {
    lassign [split [string trim $line]] - type name
    dict lappend modules $module [string range $type 1 end] [string range $name 1 end]
  }
}
close $handle

# An elaborated module is named after an instance, as in onx_sync$onx_pm.u_pin_sync, so the kind of
# wrapper is the name up to the dollar sign.
proc crossing_wrappers {modules module path parent} {
  set kind [lindex [split $module {$}] 0]
  set cells [dict get $modules $module]
  set found {}
  if {[dict exists $::crossing_registers $kind]} {
    set macro 0
    foreach {type name} $cells {
      if {[string match onx_ram_macro_rf* $type]} {
        set macro 1
      }
    }
    if {$kind ne "onx_ram_2c" || !($macro || $parent eq "onx_ram_1r1w")} {
      lappend found $kind $path
    }
  }
  foreach {type name} $cells {
    if {[dict exists $modules $type]} {
      lappend found {*}[crossing_wrappers $modules $type [expr {$path eq "" ? $name : "$path.$name"}] $kind]
    }
  }
  return $found
}

if {![dict exists $modules [current_design]]} {
  error "top module [current_design] is missing from the elaborated hierarchy $hierarchy"
}
set wrappers [crossing_wrappers $modules [current_design] "" ""]

# Data pins of the registers by RTL name, without the set and reset pins that all_registers also lists.
# Synthesis keeps each unit as a module and flattens the rest, so a unit boundary is a slash and any
# other level a dot, and a flop's name ends in its bit and cell type.
proc register_of {pin_name} {
  set register [string map {/ . \\ {}} [string range $pin_name 0 [expr {[string last / $pin_name] - 1}]]]
  regsub {\$.*$} $register {} register
  regsub {(\[[0-9]+\])+$} $register {} register
  return $register
}

set reset_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set reset_pins [get_full_name $pin] 1
}
set registers [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {[dict exists $reset_pins $name]} {
    continue
  }
  dict lappend registers [register_of $name] $pin
}

set crossing [dict create]
set counts [dict create]
set unmatched {}
foreach {kind path} $wrappers {
  dict incr counts $kind
  set pins {}
  foreach register [dict get $crossing_registers $kind] {
    if {[dict exists $registers $path.$register]} {
      lappend pins {*}[dict get $registers $path.$register]
    }
  }
  if {[llength $pins] == 0} {
    lappend unmatched $kind $path
  }
  foreach pin $pins {
    dict set crossing [get_full_name $pin] $kind
  }
}

# a wrapper without its registers was either removed whole or has had them renamed
set removed 0
set missing {}
if {[llength $unmatched] > 0} {
  set holders [dict create]
  foreach register [dict keys $registers] {
    set parts [split $register .]
    for {set level 1} {$level < [llength $parts]} {incr level} {
      dict set holders [join [lrange $parts 0 [expr {$level - 1}]] .] 1
    }
  }
  foreach {kind path} $unmatched {
    if {[dict exists $holders $path]} {
      lappend missing "$kind $path ([join [dict get $crossing_registers $kind] { or }])"
    } else {
      incr removed
    }
  }
}
if {[llength $missing] > 0} {
  error "[llength $missing] crossing wrappers have no register for their bound:\
    [join [lrange $missing 0 9] {, }][expr {[llength $missing] > 10 ? " and more" : ""}]"
}
set summary {}
foreach kind [dict keys $crossing_registers] {
  lappend summary "[expr {[dict exists $counts $kind] ? [dict get $counts $kind] : 0}] $kind"
}
puts "crossing wrappers: [join $summary {, }], $removed removed by synthesis,\
  [dict size $crossing] register pins bounded"

# A synchronizer flop takes a flop of the source domain or a pin, with nothing between but inverters
# and buffers. Logic in front of it can glitch, and bits decoded from one state can resolve apart. A
# gate counts when two of its inputs are live, so the test-mode bypass of a reset synchronizer, held by
# the case analysis above, does not.
set driven_by_logic {}
dict for {name kind} $crossing {
  if {$kind ne "onx_sync"} {
    continue
  }
  set pin [get_pins $name]
  set starts [get_fanin -to $pin -flat -startpoints_only]
  set live [dict create]
  foreach cone_pin [get_fanin -to $pin -flat] {
    dict set live [get_full_name $cone_pin] 1
  }
  set skip [list "" [get_full_name [get_cells -of_objects $pin]]]
  foreach start $starts {
    if {![get_property $start is_port]} {
      lappend skip [get_full_name [get_cells -of_objects $start]]
    }
  }
  set gates 0
  foreach cell [get_fanin -to $pin -flat -only_cells] {
    if {[lsearch -exact $skip [get_full_name $cell]] >= 0} {
      continue
    }
    set inputs_live 0
    foreach input [get_pins -of_objects $cell -filter "direction == input"] {
      if {[dict exists $live [get_full_name $input]]} {
        incr inputs_live
      }
    }
    if {$inputs_live > 1} {
      incr gates
    }
  }
  if {[llength $starts] != 1 || $gates > 0} {
    lappend driven_by_logic "$name ([llength $starts] sources, $gates gates)"
  }
}
if {[llength $driven_by_logic] > 0} {
  error "[llength $driven_by_logic] synchronizer flops are not driven by one flop alone:\
    [join [lrange $driven_by_logic 0 9] {, }][expr {[llength $driven_by_logic] > 10 ? " and more" : ""}]"
}

# CLKREQ# and WAKE# are board signals asynchronous to every clock, so their path into the pin synchronizer
# is bounded by one always-on period, the board's share included, instead of a clocked check.
set board [get_ports -quiet {clkreq_n_i wake_n_i}]
if {[llength $board] > 0} {
  set board_ends {}
  set board_resets {}
  foreach pin [get_fanout -from $board -endpoints_only -flat] {
    if {[dict exists $crossing [get_full_name $pin]]} {
      lappend board_ends $pin
    } elseif {[dict exists $reset_pins [get_full_name $pin]]} {
      lappend board_resets $pin
    }
  }
  if {[llength $board_ends] > 0} {
    set_max_delay -ignore_clock_latency [dict get $periods aon] -comment "asynchronous input" \
      -from $board -to $board_ends
  }

  # a high CLKREQ# also resets the stage that catches a short high, asynchronously
  if {[llength $board_resets] > 0} {
    set_false_path -comment "asynchronous input" -from $board -to $board_resets
  }
}

# Every path from one domain into a register of another must end in a crossing wrapper or be listed
# here, by register and with its reason, because the false paths below would hide it. At the top, an
# input port launches in the domain of its clock.
set crossing_listed [dict create]

set capture_domain_of [dict create]
dict for {clock domain} $clocks {
  foreach pin [all_registers -clock $clock -data_pins] {
    if {![dict exists $reset_pins [get_full_name $pin]]} {
      dict set capture_domain_of [get_full_name $pin] $domain
    }
  }
}

# A two-clock RAM macro counts as a register of its read clock alone, which has the clock-to-output arcs,
# so its write pins (w*) take the domain of the clock on its wclk pin instead.
set macro_write_pins [dict create]
foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"] {
  set write_clock [get_pins -of_objects $macro -filter "lib_pin_name == wclk"]
  set write_domain {}
  foreach clock [get_property $write_clock clocks] {
    set write_domain [dict get $clocks [get_name $clock]]
  }
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    set name [get_full_name $pin]
    if {[dict exists $capture_domain_of $name] && [string match w* [get_property $pin lib_pin_name]]} {
      dict set capture_domain_of $name $write_domain
      dict lappend macro_write_pins $write_domain $pin
    }
  }
}
set unbounded [dict create]
foreach launch_domain [lsort -unique [dict values $clocks]] {
  set starts {}
  dict for {clock domain} $clocks {
    if {$domain eq $launch_domain} {
      lappend starts {*}[all_registers -clock $clock -output_pins]
    }
  }
  if {$top_level && [dict exists $inputs $launch_domain]} {
    lappend starts {*}[dict get $inputs $launch_domain]
  }
  if {[llength $starts] == 0} {
    continue
  }
  foreach pin [get_fanout -from $starts -endpoints_only -flat] {
    set name [get_full_name $pin]
    if {![dict exists $capture_domain_of $name] || [dict get $capture_domain_of $name] eq $launch_domain
        || [dict exists $crossing $name]} {
      continue
    }
    set register [register_of $name]
    set listed 0
    dict for {pattern reason} $crossing_listed {
      if {[string match $pattern $register]} {
        set listed 1
      }
    }
    if {!$listed} {
      dict lappend unbounded $register "$launch_domain to [dict get $capture_domain_of $name]"
    }
  }
}
if {[dict size $unbounded] > 0} {
  set named {}
  dict for {register paths} $unbounded {
    lappend named "$register ([join [lsort -unique $paths] {, }])"
  }
  error "[dict size $unbounded] registers take a path from another clock domain outside a crossing wrapper:\
    [join [lrange $named 0 9] {, }][expr {[llength $named] > 10 ? " and more" : ""}]"
}

# The three clocks are unrelated, so every path from one domain to another is false except where it ends
# in a crossing wrapper, which gets a max delay of the shorter period of the two clocks instead and no
# hold check, because an edge of one clock may fall anywhere against the other.
# set_clock_groups is not used because it would also drop the crossing bounds. Clocks of one domain (a
# unit's gated link clock) are timed against each other.
dict for {capture capture_domain} $clocks {
  set capture_period [dict get $periods $capture_domain]
  set ends {}
  set others {}
  set pins [all_registers -clock $capture -data_pins]
  if {[dict exists $macro_write_pins $capture_domain]} {
    lappend pins {*}[dict get $macro_write_pins $capture_domain]
  }
  foreach pin $pins {
    set name [get_full_name $pin]
    if {[dict exists $capture_domain_of $name] && [dict get $capture_domain_of $name] ne $capture_domain} {
      continue
    }
    if {[dict exists $crossing $name]} {
      lappend ends $pin
    } else {
      lappend others $pin
    }
  }
  dict for {launch launch_domain} $clocks {
    if {$launch_domain eq $capture_domain} {
      continue
    }
    set launch_period [dict get $periods $launch_domain]
    if {[llength $ends] > 0} {
      set_max_delay -ignore_clock_latency [expr {min($launch_period, $capture_period)}] \
        -comment "crossing wrapper" -from [get_clocks $launch] -to $ends
      set_false_path -hold -comment "crossing wrapper, unrelated clocks have no hold relation" \
        -from [get_clocks $launch] -to $ends
    }
    if {[llength $others] > 0} {
      set_false_path -comment "unrelated clocks" -from [get_clocks $launch] -to $others
    }
  }
}

# In a unit with several domains, an input constrained against one domain and captured in another is
# false as well, because its source is a flop of the first domain outside the unit. Where it ends in a
# crossing wrapper, the bound is timed at the top.
if {!$top_level} {
  dict for {domain clock} $domain_clock {
    dict for {capture capture_domain} $clocks {
      if {$capture_domain eq $domain || [llength [dict get $inputs $domain]] == 0} {
        continue
      }
      set_false_path -comment "unrelated clocks" -from [get_clocks $clock] -through [dict get $inputs $domain] \
        -to [get_clocks $capture]
    }
  }
}

# an output of one domain launched from another is false for the same reason
dict for {launch launch_domain} $clocks {
  dict for {domain clock} $domain_clock {
    if {$domain eq $launch_domain || ![dict exists $outputs $domain]} {
      continue
    }
    set_false_path -comment "unrelated clocks" -from [get_clocks $launch] \
      -through [dict get $outputs $domain] -to [get_clocks $clock]
  }
}
