# CLOCKS
# Times are in picoseconds, the unit of the standard-cell library. A unit of
# one clock names it clk, and that clock is always the radio clock.
set radio_period 2034.5
set mac_period 2560

set radio_clock_port [get_ports -quiet clk_radio]
if {[llength $radio_clock_port] == 0} {
  set radio_clock_port [get_ports clk]
}
create_clock -name clk_radio -period $radio_period $radio_clock_port

set mac_clock_port [get_ports -quiet clk_mac]
if {[llength $mac_clock_port] > 0} {
  create_clock -name clk_mac -period $mac_period $mac_clock_port
}

# PORT GROUPS
# Ports named mac_* and rst_mac_* belong to the MAC clock, all others to the
# radio clock.
proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

set mac_inputs {}
set radio_inputs {}
foreach name [port_names [all_inputs -no_clocks]] {
  if {[string match mac_* $name] || [string match rst_mac_* $name]} {
    lappend mac_inputs $name
  } else {
    lappend radio_inputs $name
  }
}
set mac_outputs {}
set radio_outputs {}
foreach name [port_names [all_outputs]] {
  if {[string match mac_* $name]} {
    lappend mac_outputs $name
  } else {
    lappend radio_outputs $name
  }
}

# IO DELAYS
# The maximum leaves four fifths of the period to the unit, and the rest to
# the logic of the neighbouring unit. The minimum is the clock-to-output time
# of a launching register.
set io_share 0.2
set io_min 40

proc set_port_delays {clock period inputs outputs} {
  global io_share io_min
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$period * $io_share}] -clock $clock [get_ports $inputs]
    set_input_delay -min $io_min -clock $clock [get_ports $inputs]
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$period * $io_share}] -clock $clock [get_ports $outputs]
    set_output_delay -min $io_min -clock $clock [get_ports $outputs]
  }
}

set_port_delays clk_radio $radio_period $radio_inputs $radio_outputs
if {[llength $mac_clock_port] > 0} {
  set_port_delays clk_mac $mac_period $mac_inputs $mac_outputs
}

# RAW RESETS
# Each raw reset clears the crossing flops of its own clock asynchronously
# and reaches the other clock only through a synchronizer.
set raw_resets [get_ports -quiet {rst_mac_raw_n rst_radio_raw_n}]
if {[llength $raw_resets] > 0} {
  set_false_path -from $raw_resets
}

# CROSSINGS
# The pointers and the overflow count cross in Gray code, so one bit moves at
# a time and only the skew between bits matters. It is held under one radio
# period, the shorter of the two, and hold is not checked between the
# unrelated clocks. A FIFO word is read only after its write pointer has
# passed the synchronizer, so one radio period from the storage flops is
# enough. The egress quiet flag is a level that holds for the whole quiet
# time after a MAC reset, and the reset request and state of each crossing
# side hold until the other side has answered.
proc cross {from to} {
  global radio_period
  set starts [get_cells -quiet -hierarchical $from]
  if {[llength $starts] == 0} {
    return
  }
  if {$to eq ""} {
    set_max_delay -ignore_clock_latency $radio_period -from $starts
    set_false_path -hold -from $starts
  } else {
    set ends [get_cells -hierarchical $to]
    set_max_delay -ignore_clock_latency $radio_period -from $starts -to $ends
    set_false_path -hold -from $starts -to $ends
  }
}

if {[llength $mac_clock_port] > 0} {
  cross *afifo*.wr_gray_q* *afifo*.u_sync_wr_ptr.sync_q?0?*
  cross *afifo*.rd_gray_q* *afifo*.u_sync_rd_ptr.sync_q?0?*
  cross *u_wr.wr_ovf_gray* *u_ovf.u_sync.sync_q?0?*
  cross *u_mac.tx_quiet* *u_quiet_sync.sync_q?0?*
  cross *u_xrst_*.req_q* *u_xrst_*.req_sync_q*
  cross *u_xrst_*.state_q* *u_xrst_*.u_sync_state.sync_q?0?*
  cross *afifo*.store_q* ""
}
