# Asynchronous reset pins untimed until the clock tree is built
set reset_pins [all_registers -async_pins]
if { [llength $reset_pins] > 0 } {
  set_false_path -to $reset_pins
}
