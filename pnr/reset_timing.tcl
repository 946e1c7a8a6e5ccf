# Reset timing after placement

# Lift the exception on reset pins, because placement has now buffered the reset net and its
# recovery and removal checks measure a real tree. Clock tree repair then fixes them with the
# data paths.
puts "reset timing: recovery and removal checks on from clock tree synthesis"
unset_path_exceptions -to [all_registers -async_pins]
