# Ratchaburi-XPDR reset-assertion exceptions, sourced at the end of rbx.sdc

# Synthesis reads this file before mapping, so it finds no registers here and sets no exception.

# registers whose set or clear pin hangs on the net of a driver pin, through buffers and inverters
proc rbx_reset_registers {driver} {
  set registers {}
  set todo [list $driver]
  while {[llength $todo]} {
    set pin [lindex $todo 0]
    set todo [lrange $todo 1 end]
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set cell [get_cells -of_objects $load]
      set lib_pin [get_property $load lib_pin_name]
      if {$lib_pin eq "RESET_B" || $lib_pin eq "SET_B"} {
        lappend registers $cell
        continue
      }
      set lib_cell [get_lib_cells -quiet -of_objects $cell]
      if {$lib_cell ne "" && ([get_property $lib_cell is_buffer] || [get_property $lib_cell is_inverter])} {
        lappend todo [get_pins -of_objects $cell -filter "direction == output"]
      }
    }
  }
  return $registers
}

# data pins of registers, without the clock and the set and clear pins
proc rbx_data_pins {registers} {
  set pins {}
  foreach cell $registers {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {[get_property $pin lib_pin_name] ni {CLK RESET_B SET_B}} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# output pins of cells
proc rbx_output_pin {cells} {
  return [get_pins -of_objects $cells -filter "direction == output"]
}

# set and clear pins of registers
proc rbx_clear_pins {registers} {
  set pins {}
  foreach cell $registers {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {[get_property $pin lib_pin_name] in {RESET_B SET_B}} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# Both pins low reset both domains at once without a clock, which only happens at power-up, when
# nothing downstream holds state that matters. The gate that joins the pins drives the clear pins
# of the reset controller's flops alone, so these paths run through their outputs.
set rbx_core_reset [get_cells -quiet -hierarchical *core_sync_q*]
set rbx_apb_reset [get_cells -quiet -hierarchical *apb_sync_q*]
set rbx_chan_resets [get_cells -quiet -hierarchical *u_chan_rst?rst_q*]

set rbx_powerup_registers {}
foreach pin [get_pins -quiet -of_objects $rbx_core_reset -filter "direction == input"] {
  if {[get_property $pin lib_pin_name] eq "RESET_B"} {
    set gate [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
    set rbx_powerup_registers [rbx_reset_registers $gate]
  }
}
if {[llength $rbx_powerup_registers]} {
  set_false_path -from [get_ports {rst_n presetn}] -through [rbx_output_pin $rbx_powerup_registers]
}

# A domain's reset into registers that the same reset holds, whose inputs do not matter while
# they are cleared. The core reset also holds every channel, because it clears each channel's
# reset flop at once. The register file also reads its reset flop as data, but only for the APB
# outputs and the core, which stay timed.
proc rbx_cut_held {reset held} {
  set pins [rbx_data_pins $held]
  if {[llength $reset] && [llength $pins]} {
    set_false_path -from $reset -to $pins
  }
}

# Setup of a status read in the first clock of a core or channel reset, from the reset flop
# through the clear pins of the registers it holds to prdata. While a live flop of the domain is
# low the read path gives the reset values of the status words instead of the registers, and the
# live flops fall on the same edges as the reset flops. Hold stays timed, because the live flops
# cannot stop a fast clear from changing prdata within the hold time of the read that ends on
# that edge. The register-file reset stays timed.
proc rbx_cut_status {reset held ports} {
  set pins [rbx_clear_pins $held]
  if {[llength $reset] && [llength $pins] && [llength $ports]} {
    set_false_path -setup -from $reset -through $pins -to $ports
  }
}

set rbx_status_ports [get_ports -quiet {prdata[*]}]

set rbx_chan_held {}
foreach chan_reset $rbx_chan_resets {
  set held [rbx_reset_registers [rbx_output_pin $chan_reset]]
  rbx_cut_held $chan_reset $held
  rbx_cut_status $chan_reset $held $rbx_status_ports
  set rbx_chan_held [concat $rbx_chan_held $held]
}
set rbx_core_held [concat [rbx_reset_registers [rbx_output_pin $rbx_core_reset]] $rbx_chan_held]
rbx_cut_held $rbx_core_reset $rbx_core_held
rbx_cut_status $rbx_core_reset $rbx_core_held $rbx_status_ports
rbx_cut_held $rbx_apb_reset [rbx_reset_registers [rbx_output_pin $rbx_apb_reset]]
