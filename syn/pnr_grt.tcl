# Hold repair after global routing

# Repair hold at the RAM macro inputs to their own margin
# The repair runs pin by pin, so it can only follow the stock repair, which sets
# up the resizer. Three passes catch pins that a later buffer has moved.
proc thr_repair_macro_hold {margin} {
  set macros [get_cells -hierarchical * -filter "is_memory == 1"]
  if {[llength $macros] == 0} {
    return
  }
  set pins [get_pins -of_objects $macros -filter "direction == input && is_register_clock == 0"]
  set start [llength [[ord::get_db_block] getInsts]]
  for {set pass 1} {$pass <= 3} {incr pass} {
    set low [thr_low_hold_pins $pins $margin]
    puts "pnr: pass $pass, [llength $low] of [llength $pins] RAM input pins below $margin ps of hold slack"
    foreach pin $low {
      rsz::repair_hold_pin $pin 0.0 [sta::time_ui_sta $margin] 0 $::env(THR_HOLD_BUFFER_PERCENT) 10
    }
  }
  set added [expr {[llength [[ord::get_db_block] getInsts]] - $start}]
  set low [thr_low_hold_pins $pins $margin]
  puts "pnr: RAM input hold repair added $added buffers, [llength $low] pins left below $margin ps"
}

# List the pins whose hold slack is below the margin
proc thr_low_hold_pins {pins margin} {
  set low {}
  foreach pin $pins {
    set slack [get_property $pin slack_min]
    if {$slack ne "" && $slack < $margin} {
      lappend low $pin
    }
  }
  return $low
}

# Wrap the stock repair to pass the buffer budget and repair the RAM inputs after it
rename repair_timing_helper thr_stock_repair_timing_helper
proc repair_timing_helper {args} {
  thr_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(THR_HOLD_BUFFER_PERCENT)
  thr_repair_macro_hold $::env(THR_MACRO_HOLD_MARGIN)
}
