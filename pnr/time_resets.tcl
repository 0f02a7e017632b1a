# Reset recovery and removal timed again, now that placement has buffered the reset net
set reset_pins [all_registers -async_pins]
if { [llength $reset_pins] > 0 } {
  unset_path_exceptions -to $reset_pins
}
