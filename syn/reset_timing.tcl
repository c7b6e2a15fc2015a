# The repair after placement has buffered the reset nets, so the reset inputs are timed from the
# clock tree on like any other input. The clears of the reset synchronizers keep their exception.
set reset_inputs [get_ports -quiet {rst_ni presetn_i}]
unset_path_exceptions -from $reset_inputs
puts "reset inputs timed from here: [lmap port $reset_inputs {get_name $port}]"
