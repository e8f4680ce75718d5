# Take back the data-only exception of synthesis

set async_pins [all_registers -async_pins]
if {[llength $async_pins] == 0} {
  error "time_resets: the design has no asynchronous register pins"
}
unset_path_exceptions -to $async_pins

# Recovery of the released reset is timed from here on
set reset_path [find_timing_paths -to $async_pins -path_delay max -group_path_count 1]
if {[llength $reset_path] == 0} {
  error "time_resets: no timed path reaches an asynchronous register pin"
}
report_checks -to $async_pins -path_delay max -format end -group_path_count 3
