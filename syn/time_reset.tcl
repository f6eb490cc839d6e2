# Reset timing after placement

# Take back the reset cut of the constraints, now that placement has buffered
# the reset net
puts "Timing rst_n from here on"
unset_path_exceptions -from [get_ports rst_n]
