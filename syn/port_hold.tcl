# port_hold.tcl: the hold check through the ports, sourced by the timing scripts of make synth and
# the sign-off script of make pnr (syn/syn.mk; OpenSTA, a design and its SDC loaded).
# port_hold_report OUT SCENES LIMIT SDC_DUMP writes to channel OUT, for each scene of SCENES:
#   <scene> hold from inputs: <n> ports, worst slack <s> ps, <f> failing endpoints
#   <scene> hold to outputs: <n> ports, worst slack <s> ps, <f> failing endpoints
# and once:
#   port minimum input delay: largest <d> ps (limit LIMIT ps), <u> ports without a minimum
#   port minimum output delay: largest <d> ps (limit LIMIT ps), <u> ports without a minimum
# The delays are read back from the loaded constraints (write_sdc into SDC_DUMP): a minimum
# input delay is the earliest an input may change after the clock edge, a minimum output delay
# the hold margin an output is given, so a minimum above LIMIT (the least that an SoC or the
# next unit can guarantee) lets a hold path through that port pass unchecked, and a port with a
# maximum but no minimum has none of its hold paths checked. Clock sources and ports without
# any delay (false paths, clock outputs of removed child units) are not ports of the check.
# Returns 1 when a check fails: a minimum above LIMIT, a port without a minimum, a negative
# worst slack, or no hold path through the ports of a direction that has ports.

# Largest minimum delay per port and the ports with a maximum, from write_sdc's lines
# `set_input_delay <value> -clock [...] [-min|-max] ... [get_ports {<name>}]` (neither -min nor
# -max: both). dict: <kind> -> port -> value, kind min_in, max_in, min_out, max_out.
proc port_hold_delays {sdc_dump} {
  write_sdc -no_timestamp $sdc_dump
  set f [open $sdc_dump r]
  set delays [dict create min_in {} max_in {} min_out {} max_out {}]
  while {[gets $f line] >= 0} {
    if {![regexp {^set_(input|output)_delay\s+(-?[0-9.]+)\s(.*)$} $line -> dir value rest]} {
      continue
    }
    if {![regexp {\[get_ports \{([^\}]*)\}\]} $rest -> ports]} { continue }
    set side [expr {$dir eq "input" ? "in" : "out"}]
    set is_min [regexp {(^|\s)-min(\s|$)} $rest]
    set is_max [regexp {(^|\s)-max(\s|$)} $rest]
    if {!$is_min && !$is_max} {
      set is_min 1
      set is_max 1
    }
    foreach p $ports {
      if {$is_min} {
        if {![dict exists $delays min_$side $p] || $value > [dict get $delays min_$side $p]} {
          dict set delays min_$side $p $value
        }
      }
      if {$is_max} { dict set delays max_$side $p $value }
    }
  }
  close $f
  return $delays
}

# Worst hold slack (ps, or none) and failing endpoints of the paths from (to) the ports.
proc port_hold_paths {scene dir ports} {
  set key [expr {$dir eq "in" ? "-from" : "-to"}]
  set slack none
  foreach path [find_timing_paths -path_delay min -scenes $scene $key $ports] {
    set s [get_property $path slack]
    if {$slack eq "none" || $s < $slack} { set slack $s }
  }
  set count 0
  foreach path [find_timing_paths -path_delay min -scenes $scene $key $ports -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
    if {[get_property $path slack] < 0} { incr count }
  }
  if {$slack ne "none"} { set slack [format %.0f $slack] }
  return [list $slack $count]
}

proc port_hold_report {out scenes limit sdc_dump} {
  set delays [port_hold_delays $sdc_dump]
  set clock_ports {}
  foreach clk [all_clocks] {
    foreach src [get_property $clk sources] { lappend clock_ports [get_full_name $src] }
  }
  set fail 0
  foreach side {in out} {
    set names {}
    foreach p [dict keys [dict get $delays max_$side]] {
      if {[lsearch -exact $clock_ports $p] < 0} { lappend names $p }
    }
    foreach p [dict keys [dict get $delays min_$side]] {
      if {[lsearch -exact $clock_ports $p] < 0 && [lsearch -exact $names $p] < 0} {
        lappend names $p
      }
    }
    dict set ports_of $side $names
    set largest none
    set without 0
    foreach p $names {
      if {![dict exists $delays min_$side $p]} {
        incr without
        continue
      }
      set v [dict get $delays min_$side $p]
      if {$largest eq "none" || $v > $largest} { set largest $v }
    }
    if {$largest ne "none"} { set largest [format %.0f $largest] }
    set word [expr {$side eq "in" ? "input" : "output"}]
    puts $out [format \
      "port minimum %s delay: largest %s ps (limit %s ps), %d ports without a minimum" \
      $word $largest $limit $without]
    if {$without > 0 || ($largest ne "none" && $largest > $limit)} { set fail 1 }
  }
  foreach scene $scenes {
    foreach side {in out} {
      set names [dict get $ports_of $side]
      set word [expr {$side eq "in" ? "from inputs" : "to outputs"}]
      if {[llength $names] == 0} {
        puts $out "$scene hold $word: 0 ports, worst slack none ps, 0 failing endpoints"
        continue
      }
      lassign [port_hold_paths $scene $side [get_ports $names]] slack count
      puts $out [format "%s hold %s: %d ports, worst slack %s ps, %d failing endpoints" \
        $scene $word [llength $names] $slack $count]
      if {$slack eq "none" || $slack < 0} { set fail 1 }
    }
  }
  return $fail
}
