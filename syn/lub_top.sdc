proc ports_matching {ports patterns} {
  set matching {}
  foreach port $ports {
    foreach pattern $patterns {
      if {[string match $pattern [get_name $port]]} {
        lappend matching $port
        break
      }
    }
  }
  return $matching
}

# core and register clocks, 400 MHz at most (times in ps)
set core_period 2500
set apb_period 2500
set uncertainty 50
create_clock -name core_clk -period $core_period [get_ports clk_i]

# Port delays count from the clock at the registers of the neighbouring units. Synthesis gives them
# ideal virtual clocks. A layout (LUB_PORT_CLOCK_AT_REGISTER set) counts them from the clock at one
# register of the unit instead, as it arrives there at each corner, because the neighbours see the
# clock at the same corner and a virtual clock keeps one latency for all corners.
create_clock -name core_io -period $core_period

# a unit laid out alone has the core clock only
set apb_clock_port [ports_matching [all_inputs] pclk_i]
if {[llength $apb_clock_port] > 0} {
  create_clock -name apb_clk -period $apb_period $apb_clock_port
  create_clock -name apb_io -period $apb_period
}
set_clock_uncertainty $uncertainty [all_clocks]

# port timing as shares of the period
set apb_names {presetn_i paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i* prdata_o* pready_o pslverr_o}
set inputs [all_inputs -no_clocks]
set apb_inputs [ports_matching $inputs $apb_names]
set apb_outputs [ports_matching [all_outputs] $apb_names]
set core_inputs {}
foreach port $inputs {
  if {$port ni $apb_inputs} { lappend core_inputs $port }
}
set core_outputs {}
foreach port [all_outputs] {
  if {$port ni $apb_outputs} { lappend core_outputs $port }
}

# reference of the port delays, first clock pin of a register by name
proc port_clock {virtual_clock clock} {
  if {![info exists ::env(LUB_PORT_CLOCK_AT_REGISTER)]} {
    return [list -clock $virtual_clock]
  }
  set pins {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    lappend pins [get_full_name $pin]
  }
  return [list -clock $clock -reference_pin [lindex [lsort $pins] 0]]
}
set core_reference [port_clock core_io core_clk]

# The hold check of an output asks its data to change no sooner than the uncertainty less the
# minimum output delay after the clock. The minimum input delay is held to that time, so that the
# hold checks of the driving and the receiving unit together cover the path between their registers.
set output_min 0
set input_min [expr {$uncertainty - $output_min}]

set_input_delay -max [expr {0.3 * $core_period}] {*}$core_reference $core_inputs
set_input_delay -min $input_min {*}$core_reference $core_inputs
set_output_delay -max [expr {0.3 * $core_period}] {*}$core_reference $core_outputs
set_output_delay -min $output_min {*}$core_reference $core_outputs
if {[llength $apb_clock_port] > 0} {
  set apb_reference [port_clock apb_io apb_clk]
  set_input_delay -max [expr {0.3 * $apb_period}] {*}$apb_reference $apb_inputs
  set_input_delay -min $input_min {*}$apb_reference $apb_inputs
  set_output_delay -max [expr {0.3 * $apb_period}] {*}$apb_reference $apb_outputs
  set_output_delay -min $output_min {*}$apb_reference $apb_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

# clock-domain crossings
if {[llength $apb_clock_port] > 0} {
  set core_clocks [get_clocks {core_clk core_io}]
  set apb_clocks [get_clocks {apb_clk apb_io}]

  # A request leaves the register side with its write flag, address, data and strobes on one edge
  # of pclk_i, and an acknowledge leaves the core side with its read data and error on one edge of
  # clk_i. The receiving side sees the flag through its two-register synchronizer no sooner than one
  # of its own periods after that edge. Every crossing path, the synchronizer inputs included, is
  # therefore held to one period of the receiving clock, without clock latency because the clocks
  # keep no phase to each other, and is not checked for hold.
  set_max_delay -ignore_clock_latency $core_period -from $apb_clocks -to $core_clocks
  set_max_delay -ignore_clock_latency $apb_period -from $core_clocks -to $apb_clocks
  set_false_path -hold -from $apb_clocks -to $core_clocks
  set_false_path -hold -from $core_clocks -to $apb_clocks
}

# resets
set reset_inputs [ports_matching $inputs {rst_ni presetn_i}]

# A reset synchronizer (the registers of its instance u_sync) takes its reset port in
# asynchronously and releases it on its own clock, so the paths into its clears are not timed.
set synchronizer_clears {}
foreach pin [all_registers -async_pins] {
  set name [get_full_name $pin]
  if {[string match {u_sync.*} $name] || [string match {*.u_sync.*} $name]} {
    lappend synchronizer_clears $pin
  }
}
if {[llength $synchronizer_clears] > 0} {
  set_false_path -to $synchronizer_clears
}

# The reset of a unit comes from the register of the core reset synchronizer and reaches every
# clear of the unit on one net, which stays unbuffered until the repair after placement. Resets are
# therefore left out of timing up to there, as the one net would miss the clock by far and
# synthesis would relax the whole clock for it. The layout takes this exception back before the
# clock tree and times the release like any other input.
set_false_path -from $reset_inputs
