# Reset timing after CTS

# Remove the reset exception so that every later stage times rst_n
puts "Timing rst_n from here on"
unset_path_exceptions -from [get_ports rst_n]
report_checks -from [get_ports rst_n] -path_delay min_max -format end
