# Timing constraints of bnf_top (units: ASAP7 libraries use picoseconds).
#
# clk: core clock, 500 MHz. phy_clk[c]: one PHY clock per channel, 200 MHz, asynchronous to clk
# and to each other. Every port has a delay relative to its own clock: the APB, AXI, interrupt,
# reset and test-mode ports to clk, the PHY interface of channel c to phy_clk[c]. The only paths
# between clock domains are the Gray-coded pointers of the asynchronous FIFOs and the ready/busy
# levels into their synchronizers (bnf_fifo_async, bnf_sync_bit), the FIFO storage that the
# read side selects once the synchronized pointer says a word is there, and the reset and
# test-mode levels that the PHY side synchronizes. The core clock and each PHY clock are one
# asynchronous clock group each; since an asynchronous group alone would leave these paths
# untimed, the groups let the paths through (-allow_paths) and each crossing is bounded to one
# core period of data path alone (-ignore_clock_latency: the two clock trees share no timing
# relation), so the bits of a Gray pointer arrive within one destination cycle of each other
# (a skew bound below the faster period) and a pointer value never decodes to a word that is
# not yet written. Hold is not checked between unrelated clocks: a synchronizer samples at any
# phase anyway. The PHY clocks have no paths among themselves.
#
# Port budgets. The ports of bnf_top face the SoC: the APB and AXI interconnect and the
# interrupt controller on clk, the flash PHY on phy_clk[c]. Their budget is a system one: a
# quarter of the port's clock period outside the block, for a registered neighbour's clock to
# output and the wire to or from it (every output of bnf_top is registered, and the
# requirements' interfaces are registered at the far end), leaving three quarters inside.
#
# Unit by unit (syn/synth.mk synthesizes each module bnf_top instantiates with this same file),
# a port of a unit is an internal net of bnf_top: the unit at its other end spends the rest of
# the period on the same path. A flop-to-flop path from one unit to another is budgeted half a
# core period in each unit: the output delay of the driving unit's port and the input delay of
# the receiving unit's port are half a period each, so the two ends add up to one period. The
# PHY interface of bnf_phy_adapter keeps the system budget relative to its own PHY clock (it is
# a port of bnf_top too). A unit carries one channel, so its PHY ports are scalars (phy_clk,
# phy_cle, ...) or buses of one channel (phy_din[15:0], phy_ce_n[DIES_PER_CH-1:0]) instead of
# bnf_top's per-channel bits; bnf_ch_port below accepts both, and with no PHY ports (every
# other unit) no PHY clock exists.
#
# Hold: every input has a minimum delay of 20 ps and every output of 0, so each side of a port
# meets hold on its own. An input is driven by a flop of the neighbour (through its logic, if
# any), which switches no sooner than its clock to output: at least 27 ps for an ASAP7 flop at
# BC with no load, 59 ps at WC. 20 ps lies below that and above the flops' hold time (at most
# 10 ps at BC, 19 ps at WC), so a flop that samples an input port directly passes with ideal
# clocks; the clock skew between the two ends is the layout's (clock tree, hold repair).

set core_period 2000
set phy_period  5000
# system budget of a port of bnf_top, fraction of its clock period
set top_io_pct  0.25
# budget of a unit port (an internal net of bnf_top), fraction of the core period
set unit_io_pct 0.5
set min_in_delay  20
set min_out_delay 0
set bnf_is_top [expr {[current_design] eq "bnf_top"}]

create_clock -name clk -period $core_period [get_ports clk]

# Ports are looked up by name among all ports: get_ports of a bus pattern that matches no port
# ("phy_clk[*]" in a unit) stops OpenSTA with "stoi" instead of returning nothing.
proc bnf_ports_re {re} {
  set r [list]
  foreach p [concat [all_inputs] [all_outputs]] {
    if {[regexp $re [get_full_name $p]]} {
      lappend r $p
    }
  }
  return $r
}

# Port of channel c: bit c of a per-channel port of bnf_top, or the scalar port of the one
# channel of a unit (bnf_phy_adapter).
proc bnf_ch_port {name c} {
  set p [bnf_ports_re "^${name}\\\[${c}\\\]\$"]
  if {[llength $p] == 0 && $c == 0} {
    set p [bnf_ports_re "^${name}\$"]
  }
  if {[llength $p] != 1} {
    error "bnf_top.sdc: no port $name for channel $c"
  }
  return $p
}

set phy_clocks {}
set num_ch [llength [bnf_ports_re {^phy_clk\[[0-9]+\]$}]]
if {$num_ch == 0 && [llength [bnf_ports_re {^phy_clk$}]] == 1} {
  set num_ch 1
}
for {set c 0} {$c < $num_ch} {incr c} {
  create_clock -name phy_clk_$c -period $phy_period [bnf_ch_port phy_clk $c]
  lappend phy_clocks phy_clk_$c
}

foreach pc $phy_clocks {
  # Unrelated clocks: asynchronous, paths kept so that the bounds below time them.
  set_clock_groups -asynchronous -allow_paths -group clk -group $pc
  # Gray pointers, synchronizer inputs, FIFO storage to read data: one core period of data
  # path, bit to bit skew below one destination period.
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks $pc]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks $pc] -to [get_clocks clk]
  # A synchronizer's first flop resolves metastability; no hold relation between the clocks.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks $pc]
  set_false_path -hold -from [get_clocks $pc] -to [get_clocks clk]
}
if {[llength $phy_clocks] > 1} {
  # PHY clocks of different channels: no path between them (each channel's logic is its own).
  set groups [list]
  foreach pc $phy_clocks {
    lappend groups -group $pc
  }
  set_clock_groups -asynchronous {*}$groups
}

# Core-side ports.
set core_in [list]
foreach p [all_inputs -no_clocks] {
  set n [get_full_name $p]
  if {![string match "phy_*" $n]} {
    lappend core_in $p
  }
}
set core_out [list]
foreach p [all_outputs] {
  set n [get_full_name $p]
  if {![string match "phy_*" $n]} {
    lappend core_out $p
  }
}
set core_io_delay [expr {$core_period * ($bnf_is_top ? $top_io_pct : $unit_io_pct)}]
set_input_delay  -max $core_io_delay -clock clk $core_in
set_output_delay -max $core_io_delay -clock clk $core_out
set_input_delay  -min $min_in_delay  -clock clk $core_in
set_output_delay -min $min_out_delay -clock clk $core_out

# PHY ports of channel c, relative to phy_clk[c]; ce_n and rb_n are per die.
set dies [expr {$num_ch > 0 ? [llength [bnf_ports_re {^phy_ce_n\[[0-9]+\]$}]] / $num_ch : 0}]
for {set c 0} {$c < $num_ch} {incr c} {
  set ins  [list [bnf_ch_port phy_rst_n $c] [bnf_ch_port phy_din_valid $c]]
  set outs [list [bnf_ch_port phy_cle $c] [bnf_ch_port phy_ale $c] \
                 [bnf_ch_port phy_wen $c] [bnf_ch_port phy_ren $c]]
  for {set b 0} {$b < 16} {incr b} {
    set i [expr {$c * 16 + $b}]
    lappend ins  [get_ports "phy_din\[$i\]"]
    lappend outs [get_ports "phy_dout\[$i\]"]
  }
  for {set d 0} {$d < $dies} {incr d} {
    set i [expr {$c * $dies + $d}]
    lappend ins  [get_ports "phy_rb_n\[$i\]"]
    lappend outs [get_ports "phy_ce_n\[$i\]"]
  }
  set_input_delay  -max [expr {$phy_period * $top_io_pct}] -clock phy_clk_$c $ins
  set_output_delay -max [expr {$phy_period * $top_io_pct}] -clock phy_clk_$c $outs
  set_input_delay  -min $min_in_delay  -clock phy_clk_$c $ins
  set_output_delay -min $min_out_delay -clock phy_clk_$c $outs
}
