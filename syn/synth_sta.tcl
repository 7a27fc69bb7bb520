# Pre-placement STA of one synthesized netlist at one corner (OpenSTA; run by syn/synth.mk).
#
# Environment: SYN_TOP (module), SYN_NETLIST (the flow's 1_2_yosys.v), SYN_LIBS (the corner's
# Liberty files: standard cells and macros), SYN_LEFS (technology, cell and macro LEF files),
# SYN_DONT_USE (the platform's don't-use cells), SYN_SDC (syn/bnf_top.sdc), SYN_CORNER (WC or
# BC), SYN_OUT (output folder). Run by openroad.
#
# Before placement only data pins are timed: the reset nets are not buffered yet (one net drives
# every flop's SETN/RESETN), so recovery/removal checks say nothing. The endpoints are
#   - the D pin of every flip-flop (all_registers -data_pins also returns the asynchronous
#     SETN/RESETN pins of the DFFASRHQN cells; those are dropped by name),
#   - every input pin of a fakeram7 / fakeregfile macro except its clocks (clk, wclk, rclk):
#     address, data, enables, write mask, which have setup/hold checks in the macro Liberty,
#   - every output port (set_output_delay of the SDC).
# Setup (max) and hold (min) are checked on them with ideal clocks and no wire parasitics, after
# the electrical repair that the flow makes before any timing-driven step (repair_design:
# buffering for the libraries' slew, capacitance and fan-out limits, with the platform's
# don't-use cells; no sizing for timing). Synthesis leaves a register that drives tens of macro
# pins (a bank's write enable, the min-sum decoder's write strobe) as one unbuffered net, whose
# single stage alone would miss the period: that is a buffer tree for the layout flow, not
# logic depth.
#
# Writes, in SYN_OUT:
#   paths_<corner>.tsv   per endpoint the worst path per path group, for max and min:
#                        "PATH <max|min> <capture clock> <slack ps> <startpoint> <endpoint>
#                        <levels> <slowest stage ps> <its cell> <its fanout>", the last four
#                        for the 20 worst paths per check and clock, the worst failing path of
#                        each start/end register pair, and other failing ones up to 3,000 per
#                        check ("-" otherwise); preceded by "ENDPOINTS <flop D> <macro
#                        inputs> <outputs>" and ended by "END" (a report without END is
#                        incomplete)
#   <corner>_setup.rpt, <corner>_hold.rpt   the 20 worst paths per path group, in full

foreach v {SYN_TOP SYN_NETLIST SYN_LIBS SYN_LEFS SYN_SDC SYN_CORNER SYN_OUT} {
  if {![info exists ::env($v)] || $::env($v) eq ""} {
    puts "synth_sta.tcl: $v not set"
    exit 1
  }
}
set top    $::env(SYN_TOP)
set corner $::env(SYN_CORNER)
set out    $::env(SYN_OUT)

foreach lef $::env(SYN_LEFS) {
  read_lef $lef
}
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)
if {[info exists ::env(SYN_DONT_USE)] && $::env(SYN_DONT_USE) ne ""} {
  set_dont_use $::env(SYN_DONT_USE)
}
repair_design

# Endpoints: data pins only (see above).
set reg_d [list]
foreach p [all_registers -data_pins] {
  if {[lindex [split [get_full_name $p] /] end] eq "D"} {
    lappend reg_d $p
  }
}
set macro_in [list]
foreach inst [get_cells -quiet *] {
  set ref [get_property $inst ref_name]
  if {[string match fakeram* $ref] || [string match fakeregfile* $ref]} {
    foreach p [get_pins -quiet -of_objects $inst -filter "direction == input"] {
      set n [lindex [split [get_full_name $p] /] end]
      if {$n ni {clk wclk rclk}} {
        lappend macro_in $p
      }
    }
  }
}
set outs [all_outputs]
set eps [concat $reg_d $macro_in $outs]

# Logic levels of a path (cell outputs after the startpoint) and its slowest stage: delay, cell
# and fan-out (an unbuffered net shows as one slow stage with a large fan-out).
proc bnf_path_stages {pe} {
  set levels 0
  set worst -1.0
  set worst_cell "-"
  set worst_fo 0
  set prev ""
  set first 1
  foreach pt [get_property $pe points] {
    set pin [get_property $pt pin]
    set arr [get_property $pt arrival]
    set name [get_full_name $pin]
    if {!$first && [string first / $name] >= 0 && [get_property $pin direction] eq "output"} {
      incr levels
      set d [expr {$arr - $prev}]
      if {$d > $worst} {
        set worst $d
        set worst_cell [get_property [get_cells -of_objects $pin] ref_name]
        set worst_fo [llength [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
                                 -filter "direction == input"]]
      }
    }
    set first 0
    set prev $arr
  }
  return [list $levels [format %.1f $worst] $worst_cell $worst_fo]
}

set tsv [open $out/paths_$corner.tsv w]
puts $tsv "ENDPOINTS\t[llength $reg_d]\t[llength $macro_in]\t[llength $outs]"
foreach check {max min} {
  if {[llength $eps] == 0} {
    break
  }
  set pes [find_timing_paths -path_delay $check -to $eps -group_path_count 10000000 \
             -endpoint_path_count 1]
  # Which paths get the stage analysis: the 20 worst per capture clock, and failing ones.
  set rows [list]
  set i 0
  foreach pe $pes {
    set clk [get_property $pe endpoint_clock]
    set clk_name [expr {$clk eq "" ? "none" : [get_name $clk]}]
    lappend rows [list $i [get_property $pe slack] $clk_name]
    incr i
  }
  # Failing paths: the worst of each start/end register pair (bit indices folded) first, then
  # others while fewer than 3,000 have been analysed.
  set detail [dict create]
  set per_clock [dict create]
  set pairs [dict create]
  set sorted [lsort -real -index 1 $rows]
  foreach r $sorted {
    lassign $r i slack clk_name
    dict incr per_clock $clk_name
    if {[dict get $per_clock $clk_name] <= 20} {
      dict set detail $i 1
    }
    if {$slack < 0} {
      set pe [lindex $pes $i]
      set key [regsub -all {\[[0-9]+\]} "[get_full_name [get_property $pe startpoint]]\
        [get_full_name [get_property $pe endpoint]]" {[*]}]
      if {![dict exists $pairs $key]} {
        dict set pairs $key 1
        dict set detail $i 1
      }
    }
  }
  foreach r $sorted {
    lassign $r i slack clk_name
    if {$slack >= 0 || [dict size $detail] >= 3000} {
      break
    }
    dict set detail $i 1
  }
  foreach r $rows {
    lassign $r i slack clk_name
    set pe [lindex $pes $i]
    set sp [get_full_name [get_property $pe startpoint]]
    set ep [get_full_name [get_property $pe endpoint]]
    if {[dict exists $detail $i]} {
      set st [bnf_path_stages $pe]
    } else {
      set st [list - - - -]
    }
    puts $tsv [format "PATH\t%s\t%s\t%.2f\t%s\t%s\t%s" $check $clk_name $slack $sp $ep \
                 [join $st "\t"]]
  }
}
puts $tsv "END"
close $tsv

if {[llength $eps] > 0} {
  report_checks -path_delay max -to $eps -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout} -digits 1 > $out/${corner}_setup.rpt
  report_checks -path_delay min -to $eps -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout} -digits 1 > $out/${corner}_hold.rpt
}
puts "synth_sta.tcl: $top $corner: [llength $reg_d] flop D, [llength $macro_in] macro inputs,\
  [llength $outs] outputs"
exit 0
